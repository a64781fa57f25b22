Power sequencer
---------------

The power sequencer (``chb_power_seq``) turns the activity sums of one window into cluster and
die power. It is the only client of the log converter, converts every activity sum as it arrives,
and keeps the log activities in two operand rings. At the boundary that starts a run it samples
the applied voltage codes and the filtered temperatures. The run then issues a fixed list of 119
LNS operations from a fixed epoch cycle, software-pipelined across the clusters. Apart from the log
activities, every value the run holds belongs to a cluster. A core power is written into its
cluster's store when it returns and is replaced by the pair sum that consumes it, so core powers
are neither kept nor readable. The cluster and die powers are published at the boundary that ends
the epoch of the run. The voltage logs are driven straight from their working store, so they take
the new values during the run.

Per cluster c the model is

``P_c = sum over the four cores k of (A_k x C x V'_c^2) + a x 2^(b x T_c) x 2^(c x v_c)``

where ``A_k`` is the activity sum of core k scaled by ``2^ACT_EXPONENT`` of its window, ``V'_c``
is the voltage code plus ``VOLT_OFFSET`` scaled by ``2^VOLT_EXPONENT``, ``T_c`` and ``v_c`` are the
raw temperature and voltage codes, and ``C`` and ``a`` are the LNS settings ``LOG_C`` and
``LEAK_A``, which are shared by all clusters. The coefficients b and c (not the cluster index) are
``LEAK_B_COEF / 2^(LEAK_B_SHIFT + 10)`` and ``LEAK_C_COEF / 2^(LEAK_C_SHIFT + 10)``, as the SCALE
operations below apply them. The frequency ratio does not appear, because the epoch activity count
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
     - Active power model settings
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
     - Applied voltage code per cluster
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
     - ``log2 V'`` per cluster of the latest run (LNS word of ``V'``)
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

At the boundary that starts a run, ``vcode_i[c]`` and ``temperature_i[c]`` are sampled for every
cluster. The voltage conversion of cluster c is presented in epoch cycle 17 + c of the run epoch
with ``value = vcode[c] + VOLT_OFFSET`` (a 9-bit sum), ``exponent = VOLT_EXPONENT`` and
``tag = 32 + c``. Its result is ``L_V[c]``, the LNS word of ``V'_c``, and ``cluster_log_v_o[c]``
takes it at the end of the cycle in which it arrives. Activity sums must not arrive in cycles 16
to 23 of a run epoch. The converter flags are not used.

Run start
~~~~~~~~~

A run starts at a boundary when at least one activity sum has been received since reset and the
previous run has completed. The boundary then samples the codes above, and the first LNS request
is presented in epoch cycle 24 (``S`` below). The run reads the log activities from cycle
``S + 40``, so the sums of cores 29 to 31, which arrive in cycles 0 to 2, are part of it.

The log activities are held in two rings of 16, filled in arrival order. Ring 0 takes cores 4c
and 4c + 1 and ring 1 takes cores 4c + 2 and 4c + 3, and each ring is read at its head in the same
order. The sums must therefore arrive in core order, exactly 32 between two runs, as the activity
accumulator sends them. ``act_core_i`` is checked by an assertion only.

Operations
~~~~~~~~~~

The run presents each request at a fixed cycle and nothing in the cycles between. The power stage
has the high-priority arbiter port, so each request is accepted in the cycle it is presented. Every
request has ``ext = 0``, ``a_ext = 0``, and ``coef = 0`` and ``shift = 0`` unless it is a SCALE.
Operand B is the zero word for SCALE. A raw code placed in an operand is the word with zero 0, sign
0 and the code as its log field, so temperature code 512 is the value ``2^(512/1024)``. The index c
runs over the clusters 0 to 7, i over the cores of a cluster (0 to 3), and k is ``4c + i``. The
requests and their cycles are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 10 24 24 26

   * - Cycle
     - Op
     - A
     - B
     - Result
   * - ``S + 2c``
     - SCALE
     - raw ``T_c``, ``coef = LEAK_B_COEF``, ``shift = LEAK_B_SHIFT``
     - zero
     - ``t_c``
   * - ``S + 2c + 1``
     - MUL
     - ``L_V[c]``
     - ``L_V[c]``
     - ``q_c`` (``V'^2``)
   * - ``S + 16 + 3c``
     - MUL
     - ``LEAK_A``
     - ``t_c``
     - ``u_c``
   * - ``S + 17 + 3c``
     - MUL
     - ``LOG_C``
     - ``q_c``
     - ``K_c``
   * - ``S + 18 + 3c``
     - SCALE
     - raw ``v_c``, ``coef = LEAK_C_COEF``, ``shift = LEAK_C_SHIFT``
     - zero
     - ``w_c``
   * - ``S + 40 + 3c``
     - MUL
     - ``u_c``
     - ``w_c``
     - leakage ``G_c``
   * - ``S + 41 + 3c + i``, i = 0 to 1
     - MUL
     - ``A_k``
     - ``K_c``
     - core power ``p_k``
   * - ``S + 64 + 3c``
     - ADD
     - ``p_4c``
     - ``p_4c+1``
     - ``x_c``
   * - ``S + 63 + 3c + i``, i = 2 to 3
     - MUL
     - ``A_k``
     - ``K_c``
     - core power ``p_k``
   * - ``S + 90 + c``
     - ADD
     - ``p_4c+2``
     - ``p_4c+3``
     - ``y_c``
   * - ``S + 100 + c``
     - ADD
     - ``x_c``
     - ``y_c``
     - dynamic power ``D_c``
   * - ``S + 110 + c``
     - ADD
     - ``D_c``
     - ``G_c``
     - cluster power ``P_c``
   * - ``S + 127 + j``, j = 0 to 3
     - ADD
     - ``P_2j``
     - ``P_2j+1``
     - ``d_j``
   * - ``S + 139 + j``, j = 0 to 1
     - ADD
     - ``d_2j``
     - ``d_2j+1``
     - ``e_j``
   * - ``S + 150``
     - ADD
     - ``e_0``
     - ``e_1``
     - die power

Every dependent request is presented at least 10 cycles after the request it depends on, and a
result overwrites a store entry only after the last request that reads the old value has been
presented. The list therefore holds for any LNS latency L from 1 to 8 cycles. The result of the
last request arrives in cycle ``S + 150 + L``, which is cycle 179 with the product LNS unit
(L = 5).

Publication
~~~~~~~~~~~

A run completes in the cycle after its die power result arrives. ``status_o.finish_cycle`` takes
the epoch cycle in which that result arrived and holds it until the next run completes.

``result_valid_o`` is high in cycle 319 of an epoch in which a run completed, and on the boundary
that follows, ``cluster_power_o``, ``die_power_o`` and the power fields of ``status_o`` take the
results of that run. ``result_valid_o`` is low in every other cycle.

The published cluster and die powers change only on a boundary edge, all on the same edge, and
hold for the whole epoch that follows. The limit stage therefore reads one consistent set of
powers while the next run works in the stores. The top level checks this rule with the assertion
``a_powers_change_at_boundary``.

The voltage logs are not held for publication. ``cluster_log_v_o`` holds the previous run up to
cycle 18 of the run epoch and the new run from cycle 29, and between the two it can show a mix of
both. The limit controller reads the voltage logs before they change, so it still sees the run
whose powers it uses.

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
   * - Window exponent
     - Not reset. It is first read in cycle 0 of epoch 1, after the boundary edge that ends epoch 0
       has loaded it.
   * - ``result_valid_o``, ``status_o.overrun``, ``status_o.finish_cycle``
     - 0
   * - Run state
     - No run active, no sum received

Zero and saturation
~~~~~~~~~~~~~~~~~~~

A zero activity sum gives a zero log activity and a zero core power. A zero ``V'`` (code and
offset both 0) gives zero dynamic power for the cluster, and a zero ``LEAK_A`` gives zero
leakage. Zero words pass through every operation as the LNS unit defines, so an idle cluster with
no leakage publishes a zero cluster power. Overflow and underflow are those of the LNS unit, and
the sequencer does not act on the flags.

Flop inventory
~~~~~~~~~~~~~~

Apart from the 32 log activities, the sequencer holds only values of a cluster or of the die. The
state is listed in the following table, with the flops that ``make synth-units`` keeps for it.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - State
     - Bits
     - Why it is held
   * - Log activity rings
     - 512
     - 32 log activities, which arrive one per cycle before the run and are read by the products
   * - First, second, cluster and third stores
     - 544
     - Four words per cluster for factors, core powers waiting for their pair sum, tree sums and
       the cluster power until publication, and the die tree sums
   * - Voltage logs
     - 128
     - ``L_V`` per cluster, an operand of the run and read by the limit controller
   * - Window exponent
     - 6
     - ``ACT_EXPONENT`` of the epoch that just ended, for the sums of cores 29 to 31 that arrive in
       cycles 0 to 2
   * - Boundary samples
     - 144
     - Voltage code and temperature per cluster, as sampled at the boundary
   * - Die power
     - 17
     - Result of the run until publication
   * - Published powers
     - 153
     - Cluster and die powers held for the whole epoch after publication
   * - LNS request
     - 56
     - Registered request and its valid. The source and extension fields are constant and take
       no flop.
   * - Log converter request
     - 37
     - Registered request and its valid
   * - Run control
     - 37
     - Round (one flop per round after synthesis), cluster, slot and gap counters, finish cycle,
       run state and the voltage conversion flag
   * - Total
     - 1,634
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
