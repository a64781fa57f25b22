Limit controller
----------------

The limit controller (``chb_limit_ctrl``) keeps the die power under two running-average limits
and every cluster under a current limit by moving a log-frequency state per cluster. Once per
epoch it updates the short and long averages, derives a die budget from the window that binds,
splits the budget over the clusters by firmware weights, returns the unused share of clamped
clusters to the others, and applies a multiplicative frequency law. The new state of every
cluster goes through the antilog converter and is posted to the DVFS sequencer as a ratio.

The controller issues its operations in a fixed order on the low-priority port of the LNS
arbiter, so a request waits while the power stage presents one. The values of a run beside
``log_f_c`` are kept in two register files, and the computation settings are read one word at a
time from the limit settings file of the register block. The state that outlives a run is listed
in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 12 22 46

   * - State
     - Bits
     - Reset value
     - Meaning
   * - ``avg_w``
     - 23 each
     - zero word, extension 0
     - Average of window w in the extended format (Q5.16 log)
   * - ``log_f_c``
     - 15 each
     - ``log2(CFG.boot_ratio)``, 4096 in the product
     - Log-frequency state of cluster c, Q5.10
   * - ``target_ratio_o[c]``
     - 8 each
     - ``CFG.boot_ratio``
     - Last posted ratio of cluster c
   * - ``loaded``
     - 1
     - 0
     - The averages hold a value since the controller was last enabled

``log2(CFG.boot_ratio)`` is truncated to 10 fraction bits, which is exact for a power of two.

Ports
~~~~~

The ports of the unit are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 22 8 48

   * - Port
     - Type
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - 1 each
     - in
     - Clock and synchronized active-low reset
   * - ``cfg_i``
     - ``chb_limit_cfg_t``
     - in
     - ``ENABLE`` and the frequency clamps. The other fields are not used.
   * - ``set_read_o``, ``set_addr_o``
     - 1, ``chb_set_addr_t``
     - out
     - Read strobe and word number on the limit settings read port of the register block
   * - ``set_data_i``
     - ``chb_set_data_t``
     - in
     - Active slot of the word read in the previous cycle
   * - ``manual_i``
     - 1
     - in
     - Manual DVFS mode (``dvfs_cfg.manual_enable``)
   * - ``epoch_cycle_i``, ``epoch_last_i``
     - 9, 1
     - in
     - Epoch cycle and last-cycle flag
   * - ``power_valid_i``
     - 1
     - in
     - ``result_valid_o`` of the power sequencer
   * - ``cluster_power_i``, ``die_power_i``, ``cluster_log_v_i``
     - 8 x 17, 17, 8 x 17
     - in
     - Published powers ``P_c``, ``P_die`` and voltage logs ``V_c``
   * - ``hot_i``, ``critical_i``, ``fault_i``
     - 8 each
     - in
     - Per-cluster hot, critical and DVFS fault
   * - ``ext_active_i``
     - 1
     - in
     - External throttle active
   * - ``lns_req_valid_o``, ``lns_req_ready_i``, ``lns_req_o``
     - 1, 1, ``chb_lns_req_t``
     - out, in, out
     - LNS request on the low-priority arbiter port, held until ready except at an abort
   * - ``lns_rsp_valid_i``, ``lns_rsp_i``
     - 1, ``chb_lns_rsp_t``
     - in
     - LNS response, taken only when ``rsp.src`` is ``LNS_SRC_LIMIT``
   * - ``alog_req_valid_o``, ``alog_req_ready_i``, ``alog_req_o``
     - 1, 1, ``chb_alog_req_t``
     - out, in, out
     - Antilog request on the high-priority arbiter port, one cycle each
   * - ``alog_rsp_valid_i``, ``alog_rsp_i``
     - 1, ``chb_alog_rsp_t``
     - in
     - Antilog response, taken only when ``rsp.src`` is ``ALOG_SRC_LIMIT``
   * - ``target_valid_o``
     - 1
     - out
     - One-cycle pulse when a run posts its ratios
   * - ``target_ratio_o``
     - 8 x 8
     - out
     - Frequency ratio per cluster
   * - ``status_o``
     - ``chb_limit_status_t``
     - out
     - Averages, headroom, flags, log-frequency states, finish cycle and pulses

Run start and inputs
~~~~~~~~~~~~~~~~~~~~

``power_valid_i`` is sampled in cycle 319. A run starts in cycle 0 of the next epoch when that
sample was high, ``ENABLE`` is set in cycle 0 and no run was aborted on the boundary before it.
``hot_i``, ``critical_i``, ``fault_i``, ``ext_active_i`` and ``manual_i`` are sampled in cycle 0 and
used for the whole run. ``cluster_power_i`` and ``die_power_i`` are read when a request is formed,
one cycle before it is presented, and when a result that uses them arrives. They change only at a
boundary. ``cluster_log_v_i`` is read only when items 5 to 12 are formed, in cycles 5 to 12, because
the power sequencer replaces it later in the epoch. The computation settings are read during the
run as given under settings reads.

While ``ENABLE`` is low no run starts, ``loaded`` is cleared, and ``log_f_c``, the averages and the
ratios hold. The first run after reset or after ``ENABLE`` rises therefore loads the averages from
``P_die``.

Clamps
~~~~~~

The lower clamp of cluster c is ``lo_c = LOG_F_MIN``. The upper clamp ``hi_c`` is the smallest
of ``LOG_F_MAX``, ``LOG_F_HOT`` when ``hot_i[c]`` is set, ``LOG_F_EXT`` when ``ext_active_i`` is
set and ``LOG_F_SAFE`` when ``critical_i[c]`` or ``fault_i[c]`` is set. Both are compared as signed
Q5.10 values. Clamping a value x gives ``min(max(x, lo_c), hi_c)``, so the upper clamp wins when the
two cross.

Operations
~~~~~~~~~~

The run is a list of items. An item with a gap g first waits g cycles with no request. Each
operation is then presented until it is accepted, and the next item begins in the cycle after the
acceptance. The first item of a run begins in cycle 2. Every request has ``ext = 0`` and
``a_ext = 0`` unless the table gives ``ext``, and ``coef`` and ``shift`` are 0 except for SCALE.
Operand B of SCALE is the zero word. In the table, ``round(avg_w)`` is the 17-bit word of ``avg_w``
with its log rounded half up at 2^-10 (saturating at ``LNS_LOG_MAX``), and ``w'_c`` is the zero word
when cluster c is clamped and ``WEIGHT[c]`` otherwise. The index c runs over clusters 0 to 7 in
order. The items are listed in order in the following table.

.. list-table::
   :header-rows: 1
   :widths: 12 6 9 25 22 26

   * - Item
     - Gap
     - Op
     - A
     - B
     - Result
   * - 1
     - 0
     - MUL ext
     - ``avg_S``
     - ``KEEP_SHORT``
     - ``m_S``
   * - 2
     - 0
     - MUL
     - ``ALPHA_SHORT``
     - ``P_die``
     - ``n_S``
   * - 3
     - 0
     - MUL ext
     - ``avg_L``
     - ``KEEP_LONG``
     - ``m_L``
   * - 4
     - 0
     - MUL
     - ``ALPHA_LONG``
     - ``P_die``
     - ``n_L``
   * - 5 to 12
     - 0
     - MUL
     - ``CURRENT_MAX``
     - ``V_c``
     - cap ``I_c``
   * - 13, 14
     - 1, 0
     - ADD ext
     - ``m_w`` (w = S, L)
     - ``n_w``
     - ``avg_w``
   * - 15, 16
     - 8, 0
     - DIV
     - ``LIMIT_w`` (w = S, L)
     - ``round(avg_w)``
     - error ``e_w``
   * - 17, 18
     - 0
     - SUB
     - ``LIMIT_w`` (w = S, L)
     - ``round(avg_w)``
     - ``headroom[w]``
   * - 19
     - 7
     - MUL
     - ``P_die``
     - ``e``
     - die budget ``B``
   * - 20 to 27
     - 9, then 0
     - MUL
     - ``WEIGHT[c]``
     - ``B``
     - share ``s_c``
   * - 28 to 35
     - 9, then 0
     - SUB
     - ``s_c``
     - ``P_c``
     - term ``t_c``
   * - 36 + 2j, 37 + 2j (j = 0 to 3)
     - 4, then 0
     - ADD
     - ``t_2j``, ``w'_2j``
     - ``t_2j+1``, ``w'_2j+1``
     - ``u_j``, ``W1_j``
   * - 44 + 2j, 45 + 2j (j = 0, 1)
     - 7, then 0
     - ADD
     - ``u_2j``, ``W1_2j``
     - ``u_2j+1``, ``W1_2j+1``
     - ``v_j``, ``W2_j``
   * - 48, 49
     - 9, 0
     - ADD
     - ``v_0``, ``W2_0``
     - ``v_1``, ``W2_1``
     - pool ``R``, unclamped weight ``W_u``
   * - 50
     - 10
     - DIV
     - ``R``, or the zero word when ``W_u`` is the zero word
     - ``W_u``
     - pool per weight ``r``
   * - 51
     - 10
     - ADD
     - ``B``
     - ``r``
     - shifted budget ``B'``
   * - 52 to 59
     - 10, then 0
     - MUL
     - ``WEIGHT[c]``
     - ``B`` when c is clamped, else ``B'``
     - budget ``g_c``
   * - 60 to 67
     - 3, then 0
     - DIV
     - ``g_c``, or the zero word when ``P_c`` is the zero word
     - ``P_c``
     - ratio ``d_c``
   * - 68 to 75
     - 3, then 0
     - SCALE
     - ``d_c``, ``coef = GAIN_COEF``, ``shift = GAIN_SHIFT``
     - zero
     - step ``k_c``

The term sums and the weight sums alternate at each level of the two trees, so ``u_0`` to ``u_3``
are items 36, 38, 40 and 42 and ``W1_0`` to ``W1_3`` are items 37, 39, 41 and 43. An item that
uses a result held in flops is at least 10 cycles after the request that produced it even without
a wait, and an item that reads it from an operand bank at least 11 cycles, because the bank is read
in the cycle before the item is formed. The list therefore holds for any LNS latency up to 8
cycles. The term items wait 9 cycles for a different reason: the share results compare against
``P_c`` on the one power read port, which the term items use as well.

Operand banks
~~~~~~~~~~~~~

The values that a run computes per cluster and the intermediate words of its two sum trees are
held in two register files behind ``chb_ram_1r1w`` (bank X and bank Y, 32 words of 17 bits each).
Every bank word is written by one LNS result of the run, and the result tag names the word.
Operand A of a two-operand sum is in bank X and operand B in bank Y, so an item reads at most one
word of each bank. The words and the values they hold in turn during a run are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Word
     - Bank
     - Values in turn
   * - 0 to 7
     - X
     - ``s_c``, then ``t_c`` for even c, then ``g_c``
   * - 1, 3, 5, 7
     - Y
     - ``t_c`` for odd c
   * - 8, 9
     - X
     - ``m_S``, ``m_L``
   * - 8, 9
     - Y
     - ``n_S``, ``n_L``
   * - 16
     - X
     - ``u_0``, then ``v_0``, then ``R``, then ``d_0``
   * - 17
     - Y
     - ``u_1``, then ``r``, then ``d_1``
   * - 18
     - X
     - ``W1_0``, then ``W2_0``, then ``d_2``
   * - 19
     - Y
     - ``W1_1``, then ``d_3``
   * - 20
     - X
     - ``u_2``, then ``B'``, then ``d_4``
   * - 21
     - Y
     - ``u_3``, then ``v_1``, then ``d_5``
   * - 22
     - X
     - ``W1_2``, then ``d_6``
   * - 23
     - Y
     - ``W1_3``, then ``W2_1``, then ``W_u``, then ``d_7``
   * - 24 to 31
     - Y
     - ``I_c``

An item reads its bank words in the cycle before it can be formed, which is the cycle in which the
gap before it ends or the previous item is formed, and reads them again in every cycle in which it
waits for the arbiter. The words arrive in the cycle in which the item is formed. Each value is
read only by items issued after the request that produced it by the distance given under
operations, and it is overwritten only by a result of an item that is formed after its last
reader. A word is therefore never read in the cycle in which it is written.

The cap ``I_c`` is applied when budget result c arrives, so it is read in the cycle before. Bank Y
carries no operand reads from the cycle after item 51 is formed until item 68 is read. In that time
it reads in every cycle the cap of the next budget result, until the eighth has arrived. The budget
results arrive in item order, and the last of them arrives before item 68 is read.

The banks have no reset. Every word that a run reads has been written by a result of the same run,
so a word not written since reset, or left by an earlier or an aborted run, is never read. Results
that arrive after an abort are dropped before they reach a bank. A simulation assertion of the
store checks that every bank read is of a word written in the run in progress.

Settings reads
~~~~~~~~~~~~~~

``LIMIT_SHORT``, ``LIMIT_LONG``, ``ALPHA_SHORT``, ``ALPHA_LONG``, ``KEEP_SHORT``, ``KEEP_LONG``,
``CURRENT_MAX``, ``LIMIT_GAIN`` and ``WEIGHT0`` to ``WEIGHT7`` are read through the settings read
port, one word per cycle, with the timing of the bank reads above. The word read for each item is
listed in the following table. An LNS setting is bits 16:0 of the slot, and ``LIMIT_GAIN`` gives
``GAIN_COEF`` in bits 7:0 and ``GAIN_SHIFT`` in bits 11:8.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Items
     - Word read
   * - 1, 3
     - ``LSET_KEEP + w``
   * - 2, 4
     - ``LSET_ALPHA + w``
   * - 5 to 12
     - ``LSET_CURRENT_MAX``
   * - 15 to 18
     - ``LSET_LIMIT + w``
   * - 20 to 27, 52 to 59
     - ``LSET_WEIGHT + c``
   * - 36 + 2j
     - ``LSET_WEIGHT + 2j``, held for item 37 + 2j
   * - 37 + 2j
     - ``LSET_WEIGHT + 2j + 1``
   * - 68 to 75
     - ``LSET_GAIN``

Item 37 + 2j adds two weights, so the first of them is read with the term sum before it and held
in a 17-bit register. The first read of a run is in its start cycle and the last in the cycle
before item 75 is formed. A run never reads in another epoch, so it uses exactly the settings
that are active in its own epoch, and a commit takes effect with the first run after its
boundary.

Result rules
~~~~~~~~~~~~

Most results are stored as returned. A comparison A > B of two LNS words is true when A is non-zero
and positive, and B is zero, negative or has a smaller log. The results listed in the following
table are stored or acted on as given, in the cycle their response arrives.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Result
     - Rule
   * - cap ``I_c``
     - ``current_limited[c]`` is set when ``P_c > I_c`` and cleared otherwise.
   * - ``avg_w``
     - When ``loaded`` is clear, ``avg_w`` takes ``P_die`` with extension 0 instead. ``loaded`` is
       set by the long-window result.
   * - error ``e_w``
     - A zero ``round(avg_w)`` under a non-zero ``LIMIT_w`` gives log ``LNS_LOG_MAX`` and sets
       ``LNS_STATUS.OVERFLOW``, which is intended. The average is zero only when the die power is
       zero, which needs ``LEAK_A`` zero together with every core idle or ``LOG_C`` at its reset
       value, so the flag reports a power model that is not programmed or not physical.
   * - ``headroom[w]``
     - Stored in the status. ``exceeded[w]`` is set when the headroom is negative and non-zero and
       cleared otherwise.
   * - ``e``
     - ``e_S`` is held when it arrives, and ``e_L`` replaces it when it binds. ``e`` is the zero
       one if either is zero (``e_S`` first), else the one with the smaller log, and ``e_S`` on a
       tie.
   * - share ``s_c``
     - ``clamped[c]`` is set when manual mode is sampled, ``current_limited[c]`` is set,
       ``log_f_c >= hi_c`` and the die is not over its limit, or ``log_f_c <= lo_c`` and
       ``P_c > s_c``. It is cleared otherwise. The die is over its limit when ``e`` is the zero
       word or its log is negative.
   * - term ``t_c``
     - Stored as the zero word when cluster c is not clamped.
   * - pool per weight ``r``
     - The zero word, with no flag, when ``W_u`` is the zero word. Operand A of item 50 is then the
       zero word, chosen from the zero flag of the stored ``W_u`` when the item is formed, and
       0 / 0 is zero. Item 51 then returns ``B`` with no flag.
   * - budget ``g_c``
     - When ``g_c > I_c``, ``g_c`` takes ``I_c`` and ``clamped[c]`` is set.
   * - ratio ``d_c``
     - The zero word, with no flag, when ``P_c`` is the zero word. Operand A of item 60 + c is then
       the zero word, chosen from the zero flag of ``P_c`` when the item is formed, and ``k_c`` is
       the zero word as well. The underflow and overflow flags of the response are kept for the
       frequency law of cluster c.
   * - step ``k_c``
     - Updates ``log_f_c`` by the frequency law below, which also reads the overflow and
       underflow flags of the response.
   * - antilog of cluster c
     - ``target_ratio_o[c]`` takes ``min(255, floor(res / 2^16 + 1/2))`` from the 48-bit result.

The frequency law applies the first rule that matches, in the order of the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - New ``log_f_c``
   * - Manual mode sampled
     - ``log_f_c`` clamped, without a step
   * - ``P_c`` zero
     - ``log_f_c`` clamped
   * - ``g_c`` zero or negative
     - ``lo_c`` clamped
   * - ``d_c`` underflowed (``rsp.underflow`` of item 60 + c set)
     - ``lo_c`` clamped
   * - ``d_c`` overflowed (``rsp.overflow`` of item 60 + c set)
     - ``hi_c``
   * - ``k_c`` underflowed (``rsp.underflow`` set)
     - ``lo_c`` clamped
   * - ``k_c`` overflowed (``rsp.overflow`` set)
     - ``hi_c``
   * - Otherwise
     - ``log_f_c + log k_c`` saturated to the Q5.10 range, then clamped

The step ``log k_c`` is ``GAIN_COEF x (log g_c - log P_c) / 2^GAIN_SHIFT`` rounded as SCALE
rounds, so ``log_f_c`` moves by k times the log error of the cluster. The gain is set by
firmware, and a positive ``GAIN_COEF`` raises the frequency of a cluster under its budget. A
negative ``GAIN_COEF`` reverses both directions.

A step whose log lies outside the Q5.10 range acts as the largest step in its own direction.
SCALE flushes a log below -16 to the zero word with underflow set, and such a step takes
``log_f_c`` to ``lo_c``. SCALE saturates a log above ``LNS_LOG_MAX`` with overflow set, and
such a step takes ``log_f_c`` to ``hi_c``. Neither rule depends on the present ``log_f_c``.
For example, with
``GAIN_COEF`` 127 and ``GAIN_SHIFT`` 0, a cluster 10% over its budget has a log error near -141
units of 2^-10, and its step of 127 x -141 = -17907 units underflows, so the cluster goes to
``lo_c``. A cluster 10% under its budget has a log error near 156 and a step of 19812, which
overflows, so it goes to ``hi_c``. At that gain every log error larger than 129 units in
magnitude takes the cluster to a clamp.

A ratio ``d_c`` whose log lies outside the Q5.10 range cannot give its step, because DIV flushes
a quotient below 2^-16 to the zero word with underflow set and saturates a quotient of 2^16 or more
at ``LNS_LOG_MAX`` with overflow set. A budget smaller than the cluster's power by a factor of more
than 2^16 is treated as no budget, so the cluster goes to ``lo_c`` in that run as for a zero
budget. A budget larger than the power by a factor of 2^16 or more acts as the largest upward
step, so the cluster goes to ``hi_c``. Neither rule depends on ``GAIN_COEF``. For example, with
``WEIGHT[c]`` = 2^-16, a die budget of 1 W and ``P_c`` = 16 W, ``g_c / P_c`` is 2^-20, the DIV
underflows, and ``log_f_c`` goes to ``lo_c`` whatever the gain, where the law at a gain of 1/16
would have stepped by only -1.25.

Both steps set their flag in ``LNS_STATUS`` (``UNDERFLOW`` or ``OVERFLOW``) and raise the
matching interrupt source, as every LNS result does. The flags then report a gain too large for
the log error of a cluster, and the law has already acted on the step. A ratio beyond the range
sets its flag in the same way, at the DIV result.

Posting
~~~~~~~

The antilog request of cluster c is presented in the cycle after its step result ``k_c`` arrives,
with ``value`` the new ``log_f_c`` (zero 0, sign 0) and ``tag = c``. The controller has the
high-priority port of the antilog arbiter, so every request is accepted in the cycle it is
presented. ``target_ratio_o[c]`` changes in the cycle after its antilog result arrives.
``target_valid_o`` is high for one cycle, in the cycle after the last antilog result, and the run
completes in that cycle. ``status_o.finish_cycle`` takes the epoch cycle in which the last
antilog result arrived.

The posting cycle follows from the item rule, the LNS latency L and the antilog latency A. The
power stage presents its requests in fixed epoch cycles from 14 to 193, as the power sequencer
schedule lists them, and an item that is due in one of them waits. Item 75 is therefore accepted
in epoch cycle 295 in an epoch with a power run, and in cycle 166 in an epoch without one. The
last antilog request is then presented in cycle 296 + L, ``finish_cycle`` is 296 + L + A and
``target_valid_o`` is high in cycle 297 + L + A (303 and 304 with L = 5 and A = 2).

Averages
~~~~~~~~

The update is ``avg_w = keep_w x avg_w + alpha_w x P_die``, with ``KEEP_w = log2(1 - alpha_w)`` and
``ALPHA_w = log2(alpha_w)`` as LNS words. Firmware must choose ``KEEP_w`` representable and set
``ALPHA_w`` to ``log2(1 - 2^KEEP_w)`` rounded to 2^-10, so that a constant ``P_die`` is a fixed
point of the update and the average is unbiased. The product with ``KEEP_w`` and the sum keep
the 6 extension bits, so updates smaller than one Q5.10 step still accumulate.

Pool
~~~~

A clamped cluster gives its term ``t_c = s_c - P_c`` to the pool. The term is positive for a
clamped cluster under its share and negative for a cluster over its share that cannot go lower,
so the pool ``R`` may be negative. The pool is spread in one pass over the unclamped clusters in
proportion to their weights. With ``r = R / W_u`` and ``B' = B + r``, an unclamped cluster
receives ``g_c = WEIGHT[c] x B'``, which is its share plus ``r x WEIGHT[c]`` to within one
rounding, and a clamped cluster keeps its share ``g_c = WEIGHT[c] x B``. Both are recomputed from
the weights, so no share is held between the split and the budgets.

A division by the zero word that can occur in normal operation presents the zero word as its
dividend, so it returns the zero word and ``LNS_STATUS.OVERFLOW`` stays clear. The rule covers
the following cases:

* Item 50 when ``W_u`` is the zero word. This happens when every cluster is clamped (manual mode,
  a light load with every cluster at ``LOG_F_MAX``, or a heavy load with every cluster at
  ``LOG_F_MIN`` and over its share) and when every unclamped cluster has a zero weight, whose
  budget is then zero in any case. ``r`` is zero, ``B'`` equals ``B`` and item 51 sets no flag.
* Items 60 to 67 when ``P_c`` is the zero word, as an idle cluster publishes with ``LEAK_A`` zero.
  The frequency law clamps ``log_f_c`` of that cluster without a step, so ``d_c`` and ``k_c``
  are not used.

Items 15 and 16 are not covered, and a zero average sets the overflow flag as given under result
rules.

A cluster at its upper clamp is not clamped while the die is over its limit, because it can
still go lower. It then takes its part of a negative pool left by a cluster that is at its minimum
and over its share, and the die comes down to its limit.

A cluster whose budget ``g_c`` after the split and the cap is zero or negative goes to ``lo_c``
in that run, whatever ``log_f_c`` was, because its budget has no log. The step ``k_c`` of that
cluster is still requested and is ignored. The rule does not set ``clamped[c]``, and it gives
way only to manual mode and to a zero ``P_c``. Two splits show it. With ``B`` = 64 W, equal
weights, clusters 0 to 5 at ``lo_c`` drawing 12 W each and clusters 6 and 7 drawing 2 W, the
pool is -24 W and ``g_6 = g_7`` = -4 W, so clusters 6 and 7 go to ``lo_c``. With ``B`` = 16 W,
weights of 1/2 on clusters 0 and 7 and zero elsewhere, cluster 0 at ``lo_c`` drawing 16 W and
cluster 7 drawing 4 W, the split leaves ``g_7`` at exactly the zero word, and cluster 7 goes
to ``lo_c``.

The current cap ``I_c = CURRENT_MAX x V_c`` is applied last, so a cluster over its cap is clamped
even when it received part of the pool. ``P_c > I_c`` is the current-limit test
``P_c / V_c > CURRENT_MAX`` written without a division. ``V_c`` is the cluster rail voltage
(``cluster_log_v_i``) and the power sequencer forms ``P_c`` as the cluster current times that
voltage, so the test compares the cluster current with ``CURRENT_MAX``. The current of each core
regulator is part of the cluster current, so a core below the rail is counted at the current it
draws from the rail, not at its own voltage.

Overrun
~~~~~~~

A run overruns when its posting pulse would come after cycle 319, whether it is late or waits for
a response that never comes. A run whose last antilog result arrives in cycle 318 posts in cycle
319 and completes normally. A run that overruns is aborted on the boundary edge.
``status_o.overrun`` is high for one cycle, in cycle 0 after that boundary, and the run due to
start in that cycle is skipped. Results that arrived up to cycle 319 keep their effect (averages,
``log_f_c`` and the ratios already taken, including an antilog result in cycle 319). No later
result is used, ``target_valid_o`` does not pulse for the aborted run and ``finish_cycle`` keeps
its value. The published ``clamped`` and ``current_limited`` flags keep those of the last run
that completed, as given under status.

The abort is the one exception to holding a request until it is accepted. An LNS request still
waiting for ready in cycle 319 is withdrawn on the boundary edge, and the antilog request due in
cycle 0 after a step result in cycle 319 is not presented. Skipping the next start lets the
responses of the aborted run drain from the LNS unit and the antilog converter before the next run
issues its first request, so no run ever uses the powers of two epochs.

Status
~~~~~~

The status fields are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``average[w]``
     - ``avg_w`` as bit 22 zero, bit 21 sign and bits 20:0 the Q5.16 log
   * - ``headroom[w]``
     - Last ``headroom[w]`` result, reset to the zero word
   * - ``exceeded[w]``
     - Average of window w above its limit, reset 0
   * - ``exceeded_rise``
     - One-cycle pulse in the second cycle in which an ``exceeded`` bit is high after it rises
       (cycles 161 and 162 of a run epoch for the short and long windows with L = 5, the bits
       being high from 160 and 161). The ``LIMIT_EXCEEDED`` source follows this pulse
   * - ``log_f[c]``
     - ``log_f_c``
   * - ``clamped[c]``, ``current_limited[c]``
     - Flags of the last completed run, reset 0
   * - ``finish_cycle``
     - Finish cycle of the latest run that posted, as given under posting, reset 0
   * - ``overrun``
     - One-cycle overrun pulse

A run works on its own ``clamped`` and ``current_limited`` flags, which the split and the
budgets use as given under result rules. Firmware sees a published copy instead. The published
flags of every cluster take the working flags together on the clock edge that raises
``target_valid_o``, so they change in the cycle in which the run completes, the cycle after the
one recorded in ``finish_cycle``. They then hold until the next run completes.
An aborted run, a skipped run and ``ENABLE`` low leave them unchanged, so after an abort they
are still the flags of the last completed run. Reset clears them, and they read 0 until the
first run completes.

Flop inventory
~~~~~~~~~~~~~~

The per-cluster values of a run and the sum trees are in the two operand banks. A value stays in
flops when it outlives a run, when it is read in parallel (``log_f_c``, the averages, the headroom
and the ratios, which the status shows), or when an item reads it together with a bank word
(``B`` with ``r`` and with ``B'``), because a third register file would replace only one word. A value that one
setting and one held word already give is recomputed on the LNS unit where it is needed, so the
shares are recomputed as ``WEIGHT[c] x B`` for the budgets. The binding error and the die budget
share one register, because the error is last used when the budget result arrives. A ratio that
underflows sets the budget-empty flag of its cluster, because the law treats it as no budget, so
only an overflowed ratio needs a flag of its own. Registers marked as gated are clocked through
one clock gate per word instead of a hold multiplexer per bit. The flops are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 34 10 8 48

   * - State held
     - Bits
     - Gated
     - Why
   * - Run start, active run, overrun pulse, ``exceeded`` history and rise pulse
     - 6
     - no
     - Start rule and one-cycle pulses
   * - Phase, item index, gap count, request valid
     - 13
     - no
     - Position in the item list
   * - LNS request
     - 64
     - yes
     - Held until the arbiter accepts it
   * - ``avg_S``, ``avg_L``
     - 46
     - yes
     - Loop state of the running averages
   * - ``headroom[w]``
     - 34
     - yes
     - Status, read by firmware at any time. ``exceeded[w]`` is its sign
   * - Extensions of ``m_S`` and ``m_L``
     - 12
     - no
     - The banks hold 17-bit words only
   * - Binding error ``e``, then die budget ``B``
     - 17
     - yes
     - Read by the budget item, the shares, ``B'`` and the budgets of clamped clusters, beside a
       bank operand
   * - Held weight
     - 17
     - yes
     - First weight of a pair, because the settings port gives one word per cycle
   * - Budget result count
     - 4
     - no
     - Address of the next cap read
   * - ``loaded``, over-limit, ``clamped``, ``current_limited``, budget empty, ratio overflow
     - 34
     - no
     - Decisions taken at one result and used at a later one, and status
   * - Manual, external, hot and safe conditions
     - 18
     - no
     - Sampled in cycle 0 for the whole run
   * - Published ``clamped`` and ``current_limited``
     - 16
     - yes
     - Status of the last completed run, read by firmware at any time
   * - ``log_f_c``, 8 x 15
     - 120
     - yes
     - Controller state of the frequency law, read in parallel by the status
   * - Antilog request and valid
     - 25
     - yes
     - One request per cycle after a step result
   * - ``target_ratio_o``, 8 x 8
     - 64
     - yes
     - Posted ratios, held between posts and read by the DVFS sequencer in the cycle before each visit
   * - Posting pulse, antilog count, finish cycle
     - 14
     - no
     - Posting and status

The RTL holds 504 flop bits, 16 of them the published status flags, and two register files. The
banks replace 272 gated flops with their 16 clock gates and the read multiplexers of the working
bank and the caps. The register block holds the settings, so the controller has no multiplexers
over the weights either.

Test cases
~~~~~~~~~~

The testbench must cover the runs with a zero divisor listed in the following table, with
``IRQ_ENABLE`` bit 10 set.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Expected
   * - Light load. ``ENABLE`` set, both limits 100 W, ``CURRENT_MAX`` 100 A so that no cluster is
       current-limited, every ``WEIGHTn`` 1/8, ``LOG_F_MAX`` 8.0, and the die drawing 40 W, 5 W
       in each cluster. Every ``log_f_c`` is first raised to 8.0 by several runs at this load
       with ``GAIN_COEF`` 64 and ``GAIN_SHIFT`` 7, because each budget of 12.5 W is above the
       cluster power.
     - ``LNS_STATUS`` 0 and ``irq`` low in every run. Once every ``log_f_c`` is at 8.0, every
       cluster is clamped, ``r`` is the zero word and ``B'`` equals ``B`` in every run.
   * - Manual mode. ``MANUAL_ENABLE`` and ``ENABLE`` both set, at the light load above
     - Every cluster clamped, ``r`` the zero word, ``B'`` equal to ``B``, every ``log_f_c``
       clamped without a step, ``LNS_STATUS`` 0 and ``irq`` low in every run
   * - Manual mode with an idle cluster. ``MANUAL_ENABLE`` and ``ENABLE`` both set, ``LEAK_A``
       zero and every core of one cluster idle, so that its ``P_c`` is the zero word
     - Every cluster clamped, ``r`` the zero word, item 60 + c of the idle cluster presenting
       the zero word as both operands, every ``log_f_c`` clamped without a step, ``LNS_STATUS``
       0 and ``irq`` low in every run

The three cases are ``test_window_settings.ClampedLightLoadTest``, ``ClampedManualTest`` and
``ClampedManualIdleClusterTest`` of ``make top-spec``. The unit testbench covers the same
dividends in ``test_limit_ctrl.test_every_cluster_clamped`` and
``test_limit_ctrl.test_zero_cluster_power``.

The unit testbench also checks the steps at ``GAIN_COEF`` 127 and -128 with ``GAIN_SHIFT`` 0
and 15 and at small gains in ``test_limit_ctrl.test_gain_extremes``, and the published flags
around an aborted run in ``test_limit_ctrl.test_flags_after_abort``. A zero, a negative and a tiny
positive current cap are checked in ``test_limit_ctrl.test_cap_to_minimum``, and a ratio below and
a ratio above the log range at a positive, a negative, a zero and the minimum ``GAIN_COEF`` in
``test_limit_ctrl.test_ratio_beyond_range``. ``test_limit_ctrl.test_response_noise`` drives
random words on the LNS response port while its valid is low, and responses of the power stage
with random tags and flags, and checks that no result changes.
