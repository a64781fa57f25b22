Power sequencer
---------------

The power sequencer (``chb_power_seq``) turns the activity sums of one window into cluster and die
power. It is the only client of the log converter, converts every activity sum as it arrives, and
writes the log activities into a register file. A run reads the rail voltage codes, the core
voltage codes and the filtered temperatures at its inputs in the cycles that form the requests
using them, and it converts the voltage codes early in the run. The run then issues a fixed list
of 151 LNS operations at fixed epoch cycles, ahead of the limit stage. Every value the run computes
is written to one of two operand register files, one for operand A and one for operand B of the
requests, and each request reads at most one word of each. The log requests and the search for the
highest core code are held in ``chb_power_conv``, and the register files, the result register and
the flops per cluster in ``chb_power_store``. The cluster and die powers are published at the
boundary that ends the epoch of the run. ``LOG_C`` and ``LEAK_A`` are read from the power model
settings file of the register block.

Each core runs from its own linear regulator, which draws its output current from the cluster
rail. The model therefore forms each core's term as a current, and the power taken from the
cluster regulator is the rail voltage times the cluster current. Per cluster c the model is

``I_c = sum over the four cores k of (A_k x C x V'_k) + a x 2^(b x T_c) x 2^(c x m_c) / V'(m_c)``

``P_c = I_c x V'_c``

where ``A_k`` is the activity sum of core k scaled by ``2^ACT_EXPONENT`` of its window, ``V'(x)``
is a voltage code x plus ``VOLT_OFFSET`` scaled by ``2^VOLT_EXPONENT``, ``V'_k`` is ``V'`` of the
code of core k, ``V'_c`` is ``V'`` of the cluster rail code, ``m_c`` is the highest core code of
the cluster, ``T_c`` is the raw temperature code, and ``C`` and ``a`` are the LNS settings
``LOG_C`` and ``LEAK_A``, which are shared by all clusters. The core term is the core power
``A_k x C x V'_k^2`` divided by ``V'_k``, so no voltage log is doubled. The leakage power is taken
at the highest present core code of the cluster and divided by that voltage to give the leakage
current. A zero ``V'(m_c)`` gives a zero leakage current, a zero ``V'_k`` a zero core current and a
zero ``V'_c`` a zero cluster power, as the zero-dividend rule of the limit controller does for its
divisions, so unpowered cores and rails never saturate the model. The cluster current ``I_c`` is the sum of the four core
currents and the leakage current, and ``P_c`` is the cluster power that the limits, the die total
and the energy counters use. The coefficients b and c (not the cluster index) are
``LEAK_B_COEF / 2^(LEAK_B_SHIFT + 10)`` and ``LEAK_C_COEF / 2^(LEAK_C_SHIFT + 10)``, as the SCALE
operations below apply them. The current limit of the limit controller compares ``P_c`` with
``CURRENT_MAX x V'_c``, which is the comparison of ``I_c`` with ``CURRENT_MAX``, because the LNS
multiplication by ``V'_c`` adds the same log to both sides. The two differ only where a product
saturates at the ends of the format. The frequency ratio does not appear, because the epoch activity count
already scales with frequency.


Ports
~~~~~

The ports of the unit are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 22 8 50

   * - Port
     - Type
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - 1 each
     - in
     - Clock and synchronized active-low reset
   * - ``cfg_i``
     - ``chb_power_cfg_t``
     - in
     - Active power model settings. ``log_c`` and ``leak_a`` are not used.
   * - ``epoch_cycle_i``, ``epoch_last_i``
     - 9, 1
     - in
     - Epoch cycle and last-cycle flag from the timing base
   * - ``act_valid_i``, ``act_core_i``, ``act_sum_i``
     - 1, 5, 24
     - in
     - Activity sums from the accumulator
   * - ``vcode_i``
     - 8 x 8
     - in
     - Applied rail voltage code per cluster
   * - ``core_vcode_i``
     - 32 x 8
     - in
     - Present voltage code per core regulator (status ``core_vcode`` of the DVFS sequencer)
   * - ``temperature_i``
     - 8 x 10
     - in
     - Filtered temperature code per sensor, sensor c belongs to cluster c
   * - ``log_req_valid_o``, ``log_req_o``
     - 1, ``chb_log_req_t``
     - out
     - Log converter request
   * - ``log_rsp_valid_i``, ``log_rsp_i``
     - 1, ``chb_log_rsp_t``
     - in
     - Log converter response
   * - ``set_read_o``, ``set_addr_o``
     - 1, 5
     - out
     - Read strobe and word number of the power model settings file
   * - ``set_data_i``
     - 23
     - in
     - Active slot of the word read in the previous cycle
   * - ``lns_req_valid_o``, ``lns_req_ready_i``, ``lns_req_o``
     - 1, 1, ``chb_lns_req_t``
     - out, in, out
     - LNS request on the high-priority arbiter port
   * - ``lns_rsp_valid_i``, ``lns_rsp_i``
     - 1, ``chb_lns_rsp_t``
     - in
     - LNS response, taken only when ``rsp.src`` is ``LNS_SRC_POWER``
   * - ``result_valid_o``
     - 1
     - out
     - High in cycle 319 of an epoch whose run has completed
   * - ``cluster_power_o``, ``die_power_o``
     - 8 x 17, 17
     - out
     - Published cluster and die power (LNS, watts)
   * - ``cluster_log_v_o``
     - 8 x 17
     - out
     - ``log2 V'_c`` of the cluster rail per cluster (LNS word of ``V'_c``)
   * - ``status_o``
     - ``chb_power_status_t``
     - out
     - Published cluster and die power, finish cycle and overrun pulse

Conversions
~~~~~~~~~~~

A sum with ``act_valid_i`` high in epoch cycle t gives a log request in cycle t + 1 with
``value = act_sum_i``, ``tag = act_core_i`` and the activity exponent of its window. Its result
becomes the log activity ``A_k`` of core ``k = act_core_i``.

``ACT_EXPONENT`` is a setting of the activity window, like the event weights. All 32 sums of
window n are converted with the value active in epoch n, in which the window was weighted, even
though the sums of cores 29 to 31 arrive in cycles 0 to 2 of epoch n + 1, after a commit on the
boundary may have changed the setting. The sequencer holds a 6-bit window exponent for them, which
loads ``ACT_EXPONENT`` on every boundary edge and so holds the value of cycle 319 for the whole
next epoch. The request register selects the exponent by the cycle in which the sum arrives, as
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 34 20 46

   * - ``act_valid_i`` high in
     - Cores
     - Exponent of the request
   * - Epoch cycle 0, 1 or 2
     - 29 to 31
     - Window exponent
   * - Any other epoch cycle t
     - 0 to 28
     - ``ACT_EXPONENT`` as active in cycle t

A commit of ``ACT_EXPONENT`` on the boundary that ends epoch n therefore first applies to the
sums of window n + 1, as a commit of the event weights does, and its first powers are published
on the boundary that ends epoch n + 2. The run of epoch n + 1 converts every sum of window n with
the old value.

The voltage conversions of a run use the converter cycles after the last activity request of the
window. Each has ``exponent = VOLT_EXPONENT`` and the value ``code + VOLT_OFFSET``, a 9-bit sum that
reaches 510 for code 255 and offset 255 without wrapping. The conversions and their cycles in the
run epoch are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 26 12 42

   * - Cycle
     - Code
     - Tag
     - Result
   * - ``4 + c``, c = 0 to 7
     - Rail code ``vcode[c]``
     - ``32 + c``
     - ``L_V[c]``, the LNS word of ``V'_c``, written to word c of store B
   * - ``12 + k``, k = 0 to 31
     - Core code ``core_vcode[k]``
     - ``32 + k``
     - ``L_V'k``, the LNS word of ``V'_k``, written to bits 31:16 of word k of the activity store

The converter answers in request order, so the first eight voltage results of a run are the rails.
A flag set at the run start and cleared by the rail result with tag 39 tells them from the core
results with the same tags. Activity sums must not arrive in cycles 3 to 42 of a run epoch, so that
no activity request falls in cycles 4 to 43. The converter flags are not used.

The highest core code ``m_c`` of a cluster and the core that holds it are found while the core
codes are read for their requests, in cycles 11 to 42. The lowest-numbered core wins a tie, which
has no effect on the result because equal codes convert to equal logs. ``m_c`` is written to bits
39:32 of word ``4c + 3`` of the activity store together with the result of core ``4c + 3``. The
index of the core within the cluster enters an eight-entry queue of flops, which the leakage
divisions empty in the same cluster order, and ``L_V'(m_c)`` is the core log in the word of that
core.

Run start
~~~~~~~~~

A run starts at a boundary when at least one activity sum has been received since reset and the
previous run has completed, and the first LNS request is presented in epoch cycle 14. The log
activities of cores 29 to 31, which arrive in cycles 0 to 2, are in the activity store by cycle 7,
long before the first core current is requested in cycle 73.

No copy of the codes or temperatures is taken at the boundary. The run reads each of them at its
input exactly once, in the cycle of the run epoch given in the following table, and a value that
changes during the run is taken as it is in that cycle. The inputs are ignored in every other
cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Input
     - Read in cycle
     - Used by
   * - ``vcode_i[c]``
     - 3 + c
     - Rail conversion of cluster c, presented in cycle 4 + c
   * - ``core_vcode_i[k]``
     - 11 + k
     - Core conversion of core k, presented in cycle 12 + k, and the search for ``m_c`` and
       ``n_c`` of its cluster
   * - ``temperature_i[c]``
     - 13 + c
     - SCALE of ``t_c``, presented in cycle 14 + c

The conversion of a core code and the search for the highest code take the same read, so ``m_c``
is the highest of the four core codes of cluster c as they were in their read cycles, and
``L_V'n_c`` is the log of that code. The run keeps ``L_V'k`` and ``m_c`` in the activity store and
``n_c`` in the queue of core indices, and never the code itself.

The log activity of core k is written to bits 15:0 of word k of the activity store when it returns
from the converter. The sums must therefore arrive exactly once per core between two runs, as the
activity accumulator sends them. Their order does not matter to the store, and ``act_core_i`` is
checked against core order by an assertion only.

Operations
~~~~~~~~~~

The run presents its requests in a fixed order, round by round. A round takes one cluster after the
other and, within a cluster, the slots in the order listed. The first request is presented in
cycle 14 and every later one in the cycle after the request before it, except that the first
request of a round with a gap g is presented g + 1 cycles after the last request of the previous
round. The power stage holds the high-priority port of the LNS arbiter, so a limit item that is due
in a cycle with a power request waits for the next cycle without one. The limit stage presents
items 1 to 12 in cycles 2 to 13, before the run, and its later items take the round gaps and the
cycles after the die request.

The requests go ahead of the limit items because the die result must arrive by cycle 200. The
gaps of the last five rounds leave 27 cycles at the end of the run in which the limit items
proceed, so the limit stage still finishes well before the boundary. A placement that leaves some
of the earlier cycles to the limit items gains at most five cycles at the end of the limit stage,
and only with the die result in cycle 200 exactly.

Every request has ``ext = 0``, ``a_ext = 0``, and ``coef = 0`` and ``shift = 0`` unless it is a
SCALE. Operand B is the zero word for SCALE. A raw code placed in an operand is the word with zero
0, sign 0 and the code as its log field, so temperature code 512 is the value ``2^(512/1024)``. The
index c runs over the clusters 0 to 7, i over the cores of a cluster (0 to 3), k is ``4c + i`` and
``n_c`` is the core of cluster c with the highest code. The rounds are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 12 6 14 22 22 24

   * - Round
     - Gap
     - Op
     - A
     - B
     - Result
   * - Source
     - 0
     - SCALE
     - raw ``T_c``, ``coef = LEAK_B_COEF``, ``shift = LEAK_B_SHIFT``
     - zero
     - ``t_c``
   * - Factor
     - 0
     - SCALE
     - raw ``m_c``, ``coef = LEAK_C_COEF``, ``shift = LEAK_C_SHIFT``
     - zero
     - ``w_c``
   * -
     -
     - MUL, i = 0 to 3
     - ``LOG_C``
     - ``L_V'k``
     - core factor ``f_k``
   * - Leak
     - 0
     - MUL
     - ``t_c``
     - ``LEAK_A``
     - ``u_c``
   * - Core
     - 2
     - MUL
     - ``w_c``
     - ``u_c``
     - leakage power ``G_c``
   * -
     -
     - MUL, i = 0 to 3
     - ``f_k`` (i even), ``A_k`` (i odd)
     - ``A_k`` (i even), ``f_k`` (i odd)
     - core current ``i_k``
   * - Pair
     - 0
     - ADD
     - ``i_4c``
     - ``i_4c+1``
     - ``x_c``
   * -
     -
     - ADD
     - ``i_4c+2``
     - ``i_4c+3``
     - ``y_c``
   * - Divide
     - 0
     - DIV
     - ``G_c``, or the zero word when ``L_V'n_c`` is the zero word
     - ``L_V'n_c``
     - leakage current ``h_c``
   * - Quad
     - 0
     - ADD
     - ``x_c``
     - ``y_c``
     - ``z_c``
   * - Current
     - 2
     - ADD
     - ``z_c``
     - ``h_c``
     - cluster current ``I_c``
   * - Rail
     - 2
     - MUL
     - ``I_c``
     - ``L_V[c]``
     - cluster power ``P_c``
   * - Die 1, j = 0 to 3
     - 6
     - ADD
     - ``P_2j``
     - ``P_2j+1``
     - ``d_j``
   * - Die 2, j = 0 to 1
     - 8
     - ADD
     - ``d_2j``
     - ``d_2j+1``
     - ``e_j``
   * - Die 3
     - 9
     - ADD
     - ``e_0``
     - ``e_1``
     - die power

The cycle of every request follows from the order and the gaps, and is listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Result
     - Cycles
   * - ``t_c``
     - 14 + c
   * - ``w_c``
     - 22 + 5c
   * - ``f_k``
     - 23 + 5c + i
   * - ``u_c``
     - 62 + c
   * - ``G_c``
     - 72 + 5c
   * - ``i_k``
     - 73 + 5c + i
   * - ``x_c``, ``y_c``
     - 112 + 2c and 113 + 2c
   * - ``h_c``
     - 128 + c
   * - ``z_c``
     - 136 + c
   * - ``I_c``
     - 146 + c
   * - ``P_c``
     - 156 + c
   * - ``d_j``
     - 170 + j
   * - ``e_j``
     - 182 + j
   * - Die power
     - 193

Every dependent request is presented at least 10 cycles after the request it depends on, and a
result overwrites a store word only after the last request that reads the old value has been
fetched. The list therefore holds for any LNS latency L from 1 to 8 cycles. The result of the
last request arrives in cycle ``193 + L``. The schedule has no stall, because the high-priority
arbiter port accepts every request, and an assertion checks that ``lns_req_ready_i`` is high
whenever a request is presented.

The finish cycles of both stages with the product LNS unit (L = 5) and antilog converter (A = 2)
are listed in the following table, as measured by
``test_epoch_path.test_power_and_limit_on_real_arithmetic`` of ``make bench-epoch``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Stage
     - ``status_o.finish_cycle``
     - Before this schedule
   * - Power model (die result)
     - 198
     - 259
   * - Limit controller (last antilog result)
     - 303
     - 174

Operand storage
~~~~~~~~~~~~~~~

The run holds its operands in three register files behind ``chb_ram_1r1w``, which are listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Register file
     - Words x bits
     - Contents
   * - Activity store
     - 32 x 40
     - Word k holds ``A_k`` in bits 15:0 and ``L_V'k`` in bits 31:16, each as its zero flag and log
       field, and word ``4c + 3`` holds ``m_c`` in bits 39:32. Each is written with its own write
       mask. A log of a positive value has no sign.
   * - Store A
     - 32 x 17
     - Operand A of the requests
   * - Store B
     - 32 x 17
     - Operand B of the requests, and the rail voltage logs ``L_V``

Each value is written to the store of the operand position in which it is read, at the word
given in the following table. A word listed with several values takes them in the order given,
each after the last read of the one before it. The die tree reuses words 24 to 30 of both stores
after their last read.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Store
     - Word
     - Values in turn
   * - A
     - c
     - ``t_c``, ``G_c``
   * - A
     - 8 + 2c
     - ``f_4c``, ``i_4c``, ``x_c``, ``z_c``, ``I_c``
   * - A
     - 9 + 2c
     - ``f_4c+2``, ``i_4c+2``
   * - A
     - 24 + c
     - ``w_c``
   * - B
     - c
     - ``L_V[c]``
   * - B
     - 8 + c
     - ``u_c``, ``h_c``
   * - B
     - 16 + 2c
     - ``f_4c+1``, ``i_4c+1``
   * - B
     - 17 + 2c
     - ``f_4c+3``, ``i_4c+3``, ``y_c``
   * - A, B
     - 24 + j (0 to 3)
     - ``P_2j`` in A and ``P_2j+1`` in B, after the values above
   * - A, B
     - 28 + j (0 to 1)
     - ``d_2j`` in A and ``d_2j+1`` in B, after ``P``
   * - A, B
     - 30
     - ``e_0`` in A and ``e_1`` in B, after the values above

The 7-bit tag of a request names the destination of its result. Bit 6 marks a result for
publication, bit 5 selects store B over store A and bits 4:0 give the word. A result with bit 6 set
and word 24 + j is the cluster power of cluster ``2j + s`` (s the store bit), which is written both
to the store and to the publication queue. A result with bit 6 set and word 0 is the die
power and is not written to a store.

A request that is presented in cycle P is fetched in cycle P - 2 and formed in cycle P - 1. In the
fetch cycle the sequencer reads operand A from store A, operand B from store B, one word of the
activity store and a setting from the settings file, each at most once. In the next cycle the read
data, the temperature input of that cycle and the settings in ``cfg_i`` form the request, which is
registered on the edge that ends that cycle. The schedule counters therefore run one cycle ahead
of the request they describe.

A result that returns in cycle r is written on the edge that ends cycle r, and a fetch in cycle
r + 1 reads it. A request whose operand returns in its fetch cycle, which can happen at L = 8 for a
request exactly 10 cycles after its producer, does not read that store. It takes the operand from
the result register instead, which loads every power result, because a register file must never
read a word in the cycle in which it is written. No result is written to a word in the cycle in
which an older value of the same word is fetched, because each overwrite comes from a request
presented after the last fetch of the old value.

``L_V[c]`` is written to word c of store B in cycles 5 to 15. The first request with a result for
store B is ``f_1`` in cycle 24, so a rail log never meets an LNS result at the write port. The core
logs are written to the activity store in cycles 13 to 47 and the log activities in cycles 293 to
319 and 0 to 7, so the two never meet at its write port either, and every read of the activity
store falls between cycle 20 and cycle 133.

Words not written since reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register files have no reset, and a word that has not been written since reset reads as an
undefined value. The sequencer reads a word of a store only after the same run has written it.
Every word that a request fetches from store A or store B holds a result of an earlier request of
the same run or a rail log converted in the run epoch. Bits 39:16 of every activity store word that
a request reads were converted in the run epoch. Bits 15:0 of every word hold the sum of its core
for the window of the run, because a run starts only after a sum has arrived since reset, the
accumulator sends its first sums from cycle 291 of epoch 0 and every window has exactly one sum per
core. A reset during a run drops the run, and the next run writes every word again before it reads
it, so no value of a run before the reset is used.

Settings
~~~~~~~~

``LOG_C`` and ``LEAK_A`` are read through the read port of the power model settings file in the
fetch cycle of the request that takes them. The reads of a run are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Cycle
     - ``set_addr_o``
     - Request that takes the setting
   * - Cycle of ``f_k`` less 2
     - ``PSET_LOG_C`` (0)
     - MUL of ``f_k``
   * - Cycle of ``u_c`` less 2
     - ``PSET_LEAK_A`` (1)
     - MUL of ``u_c``

The slot arrives in the cycle after the read, and its bits 16:0 are placed in the operand as the
LNS word. Bits 22:17 are not used. ``set_read_o`` is low in every other cycle, and ``set_addr_o``
has no meaning while it is low. The register block returns the slot active in the read cycle, and
every read falls in cycles 21 to 67 of the run epoch, so a run uses the values of ``LOG_C`` and
``LEAK_A`` active in the epoch in which it runs. A commit of either setting on the boundary that
ends epoch n therefore first applies to the run of epoch n + 1, which converts window n, and its
first powers are published on the boundary that ends epoch n + 1. Unlike ``ACT_EXPONENT``, these
settings do not belong to the activity window, so no copy is held for them.

Publication
~~~~~~~~~~~

A run completes in the cycle after its die power result arrives. ``status_o.finish_cycle`` takes
the epoch cycle in which that result arrived on the edge that completes the run, so it changes in
the completion cycle (``POWER_STATE.FINISH_CYCLE`` reads 198 from cycle 199 of the run's epoch),
and holds it until the next run completes. The cluster
powers wait for publication in a queue of eight entries of flops, which they enter in cluster
order, and the die power waits in the result register. No later result reaches that register before the publication, because the next run
presents its first request in cycle 14 of the epoch after the boundary that publishes.

``result_valid_o`` is high in cycle 319 of an epoch in which a run completed, and on the boundary
that follows, ``cluster_power_o``, ``die_power_o`` and the cluster and die powers of ``status_o``
take the results of that run. ``result_valid_o`` is low in every other cycle.

The published cluster and die powers change only on a boundary edge, all on the same edge, and
hold for the whole epoch that follows. The limit stage therefore reads one consistent set of
powers while the next run works in the register files. The top level checks this rule with the
assertion ``a_powers_change_at_boundary``.

The rail voltage logs are not held for publication. ``cluster_log_v_o`` is a queue of eight entries
that takes ``L_V[c]`` from operand B when the request of ``P_c`` is formed, in cluster order, so
it holds the previous run up to cycle 155 of the run epoch and the new run from cycle 163, and
between the two its entries shift. The limit controller reads the voltage logs in cycles 5 to 12,
so it sees the run whose powers it uses.

Overrun
~~~~~~~

A run that has not completed at a boundary has overrun. ``status_o.overrun`` is high for one
cycle, in cycle 0 after that boundary, no run starts at that boundary, and the late run publishes
at the first boundary after it completes. Because the list above has a fixed length, a
run can overrun only when the LNS unit fails to answer within 8 cycles.

The power stage has no abort, unlike the limit stage. The LNS unit is a pipeline with neither a
stall nor a drop path, so it answers every accepted request after its fixed latency, and the
assertions ``a_latency`` and ``a_no_extra`` of ``chb_lns_unit`` check that every response comes
exactly then. A response therefore cannot be lost, and a late run can come only from a fault of
the unit itself.

Reset
~~~~~

The reset values of the outputs and the run state are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reset value
   * - ``cluster_power_o``, ``die_power_o``
     - Zero word (bit 16 set)
   * - ``cluster_log_v_o``
     - Not reset, written by the first run before any publication
   * - Register files, publication entries and result register
     - Not reset. Every word is written by the run that reads it, as described above.
   * - Highest-core flops
     - Not reset. They are loaded in cycles 11 to 43 of the run epoch before any use.
   * - Window exponent
     - Not reset. It is first read in cycle 0 of epoch 1, after the boundary edge that ends epoch 0
       has loaded it.
   * - ``result_valid_o``, ``status_o.overrun``, ``status_o.finish_cycle``
     - 0
   * - Run state
     - No run active, no sum received

Zero and saturation
~~~~~~~~~~~~~~~~~~~

A zero activity sum gives a zero log activity and a zero core current. A zero ``V'(m_c)`` (every
core of the cluster at code 0 with ``VOLT_OFFSET`` 0) gives a zero leakage current, a zero
``V'_k`` a zero core current and a zero ``V'_c`` a zero cluster power, so unpowered cores and rails
never saturate the model. A zero ``LEAK_A`` gives zero leakage.

The leakage division takes the zero word as its dividend when its divisor ``L_V'n_c`` is the zero
word. The choice is made from the zero flag of the core log when the request is formed, and the
LNS unit returns the zero word with no flag for 0 / 0. Without it the division by zero would
return the largest word with the overflow flag. Zero words pass through every other operation as
the LNS unit defines, so an idle cluster with no leakage publishes a zero cluster power. Overflow
and underflow are those of the LNS unit, and the sequencer does not act on the flags.

The currents are formed before the multiplication by the rail voltage, so the range of the format
applies to them. A core or leakage current below 2^-16 underflows to the zero word even where the
cluster power it would give is in range. With ``V'`` of 64 (a code of 64, ``VOLT_OFFSET`` 0 and
``VOLT_EXPONENT`` 0), a leakage power below 2^-10 W is therefore lost. Firmware scales the
voltages with ``VOLT_EXPONENT`` so that ``V'`` stays near 1 in the units of its choice.

Flop inventory
~~~~~~~~~~~~~~

The log activities, the core logs, the highest core codes and every operand of the run are held in
the three register files, which are one macro cell each. The codes and temperatures are not held.
The conversion index selects a rail or core code at the inputs through one 8-bit multiplexer, and
the cluster of the request being formed selects a temperature through one 10-bit multiplexer. The
highest core code is found on the code read and written to the activity store, so only its core
index stays in flops. The state left in flops is listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - State
     - Bits
     - Why it is held in flops
   * - Published powers
     - 153
     - Cluster and die powers held for the whole epoch after publication
   * - Cluster powers
     - 136
     - Results waiting for publication, all eight loaded on one edge
   * - Result register
     - 17
     - Latest power result, the operand of a request fetched in the cycle it returns and the die
       power until publication
   * - Voltage logs
     - 128
     - ``L_V`` per cluster, read in parallel by the limit controller
   * - Highest core
     - 34
     - Running highest code and its core, the highest code of the last cluster until its core
       result is written, and the queue of core indices for the leakage divisions
   * - Window exponent
     - 6
     - ``ACT_EXPONENT`` of the epoch that just ended, for the sums of cores 29 to 31 that arrive in
       cycles 0 to 2
   * - LNS request
     - 57
     - Registered request and its valid. The source and extension fields are constant and take
       no flop.
   * - Log converter request
     - 37
     - Registered request and its valid
   * - Forming stage
     - 13
     - Round, cluster, slot and valid of the request being formed, and the result register select
       of each operand
   * - Run control
     - 36
     - Round, cluster, slot and gap counters of the fetch stage, finish cycle, run state,
       conversion index and rail result flag
   * - Total
     - 617
     -

Test cases
~~~~~~~~~~

The testbench must cover the commits of the activity exponent listed in the following table. In
every case, every core runs at the same steady activity, no activity sum saturates, and
``COMMIT`` is written in epoch n before cycle 319.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Expected
   * - Recalibration. ``ACT_EXPONENT`` is -10 and every ``SHIFT_e`` is below 7. The commit adds 1
       to every ``SHIFT_e`` and sets ``ACT_EXPONENT`` to -11.
     - Every published cluster and die power is unchanged in every epoch, as equal LNS words,
       because doubling a sum changes only the integer part of its log
   * - ``ACT_EXPONENT`` alone raised by 1
     - The log requests of window n all carry the old exponent, including those of cores 29 to 31
       in cycles 1 to 3 of epoch n + 1 (their sums arrive in cycles 0 to 2), and those of window
       n + 1 all carry the new one. With ``LEAK_A`` zero, every published power doubles on the
       boundary that ends epoch n + 2 and changes on no other boundary.
   * - Commits of ``ACT_EXPONENT`` on two consecutive boundaries
     - Each window is converted with the value active in the epoch in which it closes

The three cases are ``test_window_settings.WindowRecalibrationTest``, ``WindowExponentStepTest``
and ``WindowExponentTwoCommitsTest`` of ``make top-spec``, and the unit testbench covers the last
two in ``test_power_seq.test_act_exponent_commit_on_boundary`` and
``test_power_seq.test_act_exponent_consecutive_commits``.

The unit testbench answers the settings read port one cycle after each read, from its own model
of the settings active in the read cycle, and drives other values on ``set_data_i`` in every
other cycle and on ``cfg_i.log_c`` and ``cfg_i.leak_a`` always. Besides the operation list at
every LNS latency, it covers the cases listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Case
   * - ``test_spec_cycle_table``
     - The round order and gaps give exactly the cycle table above
   * - ``test_first_run_after_reset``
     - The first run after power-up, while no register file word has been written before, and a
       run on new data after a reset at the end of a run epoch
   * - ``test_back_to_back_runs``
     - Runs in five consecutive epochs on changing activity and codes
   * - ``test_settings_commit_between_runs``
     - Commits of ``LOG_C`` and ``LEAK_A`` together and alone on consecutive boundaries, each
       applied from the run of the epoch that the commit starts
   * - ``test_saturated_activities``
     - Sums of 2^24 - 1 alone and beside zero sums, and at an exponent where the log activity
       saturates
   * - ``test_cores_below_rail``
     - Cores of every cluster at different codes below the rail, from unequal trims and a dropout,
       with the highest core in a different position in each cluster
   * - ``test_highest_code_and_offset``
     - Core and rail codes of 255 with ``VOLT_OFFSET`` 255, where the converted value is 510
   * - ``test_converter_latency_bounds``
     - The log converter answering after 1 and after 4 cycles, the bound the conversions rely on
   * - ``test_unpowered_cluster``
     - Every core of one cluster at code 0 with ``VOLT_OFFSET`` 0, where the leakage division
       takes the zero word as its dividend and the cluster power is zero
   * - ``test_highest_code_per_cluster``
     - A different highest core code in every cluster, while every code and temperature input holds
       other values in every cycle but its read cycle
