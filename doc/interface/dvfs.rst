DVFS sequencer
--------------

The DVFS sequencer (``chb_dvfs_seq``) moves every cluster between operating points with ordered
voltage and frequency transactions. A raise requests the voltage first and the frequency after the
voltage is done, and a lower requests the frequency first and the voltage after lock. One engine
serves all clusters in turn and reads and rewrites the state of one cluster per cycle. The control
state of every cluster rotates past the engine, and the pins and status of each cluster are held in
registers of their own that the engine reads and rewrites at each visit. Each cluster keeps the
state listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 8 18 56

   * - State
     - Bits
     - Reset value
     - Meaning
   * - R
     - 8
     - ``CFG.boot_ratio``
     - Applied ratio, the higher of the old and new ratio after a PLL timeout
   * - VL
     - 8
     - ``CFG.boot_vcode``
     - Lowest code the rail may hold, the last completed code unless a voltage request timed out
   * - U
     - 1
     - 0
     - The rail may be anywhere between VL and the code of the request that timed out
   * - E
     - W
     - 0
     - Elapsed ticks since the request or the drain wait started
   * - retry
     - 1
     - 0
     - The request that just timed out is raised once more after its drain
   * - L
     - 1
     - 0
     - A rule 3 lower or a rule 2 frequency raise is in flight, including its retry (see table
       commit during a request)
   * - fault, stuck
     - 1, 1
     - 0, 0
     - Cluster fault and stuck acknowledge, cleared by firmware

The settings are the active copies of the DVFS registers. The source target S of a cluster is
``target_ratio_i[c]``, which the limit controller holds between its posts, so the sequencer keeps
no copy of it.

Visit schedule
~~~~~~~~~~~~~~

Let N be ``CFG.num_clusters`` (8 in the product). Cluster c is visited in every cycle t with
t >= 2 and t mod N = c, counting cycles from 0 in the first cycle after reset. Nothing is visited in
cycles 0 and 1, so the synchronized acknowledges are valid before the engine first looks at them. A
visit samples the inputs of cycle t and loads its results on edge t, so a request, payload or
status field of cluster c changes only in cycle t + 1 of one of its visits.

Acknowledges reach the sequencer through two synchronizer flops in ``chb_top``. An acknowledge that
rises on the ``freq_lock`` or ``volt_done`` pin in cycle k is seen by visits in cycle k + 2 and
later.

Timeouts are set in visits and counted in ticks of one shared timebase. A tick is 2^K visits, with
K = ``CFG.dvfs_tick_shift``, and every cluster sees exactly one tick visit per tick. The visit in
cycle t is a tick visit when floor(t / N) mod 2^K = 0. In the product K is 5, so a tick is 32
visits or 256 cycles (0.8 us). E holds W = ``CFG.dvfs_timer_w`` bits (12 in the product).

Effective target
~~~~~~~~~~~~~~~~

Let F be the fault flag of the visited cluster after any clear of the same visit (see faults). The
effective target T of cluster c is recomputed at every visit as the smallest of the values in the
following table that apply in the visit cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Value
     - Applies when
   * - ``MANUAL_RATIO[c]``
     - ``MANUAL_ENABLE`` is set
   * - S
     - ``MANUAL_ENABLE`` is clear
   * - ``SAFE_RATIO``
     - F is set, or ``critical_i[c]`` is high
   * - ``EXT_RATIO``
     - ``ext_active_i`` is high
   * - ``HOT_RATIO``
     - ``hot_i[c]`` is high
   * - ``OP_RATIO[15]``
     - always

Caps are applied afresh at each visit and never replace S, so a cap that clears restores the
source target at the next visit. A change of ``target_ratio_i[c]`` in the cycle of a visit is
used at that visit.

Operating-point table
~~~~~~~~~~~~~~~~~~~~~

The table holds 16 entries (``OP_RATIO[i]``, ``OP_VCODE[i]``). The code needed by a ratio x,
need(x), is ``OP_VCODE[i]`` of the smallest index i < 15 with ``OP_RATIO[i]`` >= x, and
``OP_VCODE[15]`` when there is none. The table is read afresh at every visit, so a change is used
from the first visit after the boundary that makes it active. One lookup is made per visit.

Firmware must keep both columns in non-descending order, so that need(max(a, b)) is the larger of
need(a) and need(b). The decisions below rely on this, and the ordering invariants hold only for
such a table.

Decisions
~~~~~~~~~

A cluster is ready at a visit when no request of its own is high, no drain wait or retry is pending,
and both of its synchronized acknowledges are low. A cluster with stuck set is also ready while
only its regulator done is high, provided T is below R and the visit does not clear stuck, and it
then takes rule 2. A done stuck high therefore cannot hold a faulted cluster above the safe ratio.
Let X be T when F is set and max(R, T) otherwise, and V = need(X). A ready cluster takes the first rule of the following table that holds.

.. list-table::
   :header-rows: 1
   :widths: 6 44 50

   * - Rule
     - Condition
     - Action on edge t
   * - 1
     - F is clear and VL < V
     - Voltage request to V
   * - 2
     - T is below R, or T is above R with V <= VL and ``commit_pending_i`` low
     - Frequency request to T
   * - 3
     - F is clear, T equals R, VL > V or U is set, and ``commit_pending_i`` is low
     - Voltage request to V, a lower
   * - 4
     - none of the above
     - No request

A voltage request drives ``volt_target_o[c]`` with its code and ``volt_slew_o[c]`` with
``VOLT_SLEW``, raises ``volt_req_o[c]`` and clears E. A frequency request drives ``freq_ratio_o[c]``
with T, raises ``freq_req_o[c]`` and clears E. Payloads stay unchanged until the next request of the
same rail. A frequency lower needs no voltage check, because it only adds margin. A cluster without
a fault meets V <= VL anyway when rule 2 is reached, and a faulted cluster lowers its frequency even
when a table commit has raised the need above VL. The voltage is lowered only while the frequency is
at its target, whether that target was reached by a frequency lower or by a raise that a cap cut
short, so the rail follows the running ratio down. A target that changes while a transaction runs is
taken up at the next ready visit.

Handshakes
~~~~~~~~~~

Both rails use the four-phase handshake given with the top-level ports. At most one request of a
cluster is high at a time. At a visit with a request high, the acknowledge is checked before the
timer, so an acknowledge seen at the visit that would time out completes the request. Completion has
the effects in the following table and then lowers the request on edge t.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Request
     - Effect of its acknowledge
   * - Voltage
     - VL takes ``volt_target_o[c]``, and U and retry clear
   * - Frequency
     - R takes ``freq_ratio_o[c]`` and retry clears

After a request falls, whether by acknowledge or by timeout, the cluster waits for the acknowledge
of that rail to be low (the drain wait) and E is cleared on the same edge. At the first visit that
sees it low the drain ends. Without a pending retry the cluster is then handled at the same visit as
one with no request and no drain wait, so it is ready unless its other acknowledge is high. A
pending retry is raised again at that visit when it still holds. A retried voltage request still
holds when F is clear and its code is at least need(R). A retried frequency request still holds when
its ratio is below R or the need of its ratio is at most VL. A retry keeps the payload of the first
attempt and clears E. A retry that no longer holds is dropped, and the cluster is ready from its
next visit.

An acknowledge that is high at a visit of a cluster with no request high and no drain wait (after
reset, a double acknowledge or a spurious one) starts a drain wait on that rail, the voltage rail
first when both are high. No request is raised until it falls.

Timeouts, retry and drain
~~~~~~~~~~~~~~~~~~~~~~~~~

A wait is checked against its bound B, given in visits in the following table and evaluated at
every tick visit with the active settings. At a tick visit in which the awaited event has not
happened, the wait expires when E x 2^K >= B or E = 2^W - 1, and otherwise E increases by one.
Other visits leave E unchanged. The acknowledge is checked at every visit.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Wait
     - Bound B in visits
   * - Voltage request
     - ``VOLT_TIMEOUT`` + (D << ``volt_slew_o[c]``), with P the request code and D = \|P - VL\|, or
       D = 255 while U is set
   * - Frequency request
     - ``PLL_TIMEOUT``
   * - Drain wait
     - ``DRAIN_TIME``

Let Bt = min(ceil(B / 2^K), 2^W - 1), the bound in ticks. A wait that starts on edge t expires at
the (Bt + 1)-th tick visit after cycle t. A request that times out is therefore high for more than
N x 2^K x Bt cycles and for at most N x 2^K x (Bt + 1) cycles, so a timeout is exact to within one
tick and never early. In the product B is at most 98,175 visits and Bt at most 3,068 ticks, so the
limit of 2^W - 1 ticks is never reached.

A commit can change a timeout setting while a wait runs. The wait is then checked against the new
bound from the next tick visit, and E is not restarted. Its length still lies within the limits
above when Bt is taken as the smallest bound in force since the wait started for the lower limit
and as the largest one for the upper limit. A wait whose E x 2^K is at or above its new bound B
expires at the next tick visit.

A request that expires falls on edge t, ``status_o.timeout_pulse`` is high in cycle t + 1, and the
rail is taken to be anywhere between its old and new point. A voltage timeout sets VL to
min(VL, P) and sets U. A frequency timeout sets R to max(R, ``freq_ratio_o[c]``). The first timeout
sets retry. A timeout with retry already set clears it and faults the cluster. The drain
wait follows in both cases.

A drain wait that expires with the acknowledge still high faults the cluster and sets stuck, clears
retry and ends the wait, so the next visit starts a new drain wait, unless it lowers the PLL past
a stuck regulator done as described under the decisions. ``status_o.stuck[c]`` makes the
droop sequencer request level 7 for the cluster.

Faults
~~~~~~

A faulted cluster has ``status_o.fault[c]`` high and T at most ``SAFE_RATIO``. It issues no voltage
request. It still issues frequency requests by rule 2, so it falls to the safe ratio whatever its
voltage and keeps retrying while its PLL does not lock. ``status_o.fault_rise`` is high in
cycle t + 1 when the fault flag of any cluster rises on edge t.

A pulse on ``fault_clear_i[c]`` is held until the next visit of the cluster, or applied at once when
it comes in a visit cycle. The visit clears fault and stuck before anything else, and events of the
same visit can set them again, so a stuck acknowledge that is still high sets stuck again when the
next drain wait expires. VL, U and R keep the uncertainty of a timeout until a later acknowledge
completes a request on that rail.

Table commit during a request
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request cannot be withdrawn once it is raised. Two requests are decided on the need of the
active table and would leave the cluster below the need of a new table if that table became active
while they ran: a voltage lower (rule 3), which takes the rail down to the old need, and a frequency
raise (rule 2 with T above R), which takes the cluster to a ratio whose old need VL meets. The
register block and the sequencer therefore keep the operating-point table unchanged while either
is in flight. Voltage raises and frequency lowers only raise the margin of the rail, so they run
across a table commit.

Cluster c has such a request in flight (L set) from the edge that raises it until the edge on which
it completes by acknowledge, or on which its second timeout faults the cluster, or on which a
pending retry is dropped or its drain wait expires. The first timeout does not clear L, because the
retry belongs to the same request. While ``commit_pending_i`` is high no cluster starts a lower or
a frequency raise, and a retry of one already in flight is still raised. ``commit_hold_o`` is high
in every cycle in which any cluster has L set.

``commit_pending_i`` is the pending commit of the operating-point table in the register block, and
``commit_hold_o`` holds back that commit only (see the settings commit of the register block). The
table commit is made on the edge that ends cycle 319 only when ``commit_hold_o`` is low in that
cycle, and otherwise it stays pending to a later boundary. Because no new lower or frequency raise
starts while it is pending, the wait is bounded by the lifetime of the longest such request in
flight (request, timeout, drain, retry, second timeout) and one epoch. Rule 1 then raises the
voltage at the first visit after the commit if the new table needs it, before any frequency raise.

For example, cluster 2 lowers its rail from code 120 to 100 for ratio 30, and firmware commits a
table in which ratio 30 needs 110 while the request is high. The table commit waits until the lower
has completed at 100, and the next visit after the commit raises the rail to 110. In a second
example cluster 2 runs at ratio 20 on code 100 and raises its frequency to 24, which the active
table allows at code 100. A table that raises the need of ratio 24 to 110 is committed while the
PLL request is high. The table commit waits until the PLL has locked, and the next visit raises
the rail to 110. No frequency raise starts between the write of ``COMMIT`` and the table commit.

Ordering invariants
~~~~~~~~~~~~~~~~~~~

The following rules hold in every cycle while the table is in order, and they are checked by
assertions and by the formal proof.

- A frequency raise (a request to a ratio above R) that rises on edge t has a ratio whose need in
  the table of cycle t is at most VL. Frequency lowers are exempt because a faulted cluster lowers
  whatever its voltage.
- A voltage request that rises on edge t has a code at least need(R) in the table of cycle t.
- At most one request of a cluster is high.
- A request never stays high for more than N x 2^K x (Bt + 1) cycles, with Bt the largest bound
  in force since it rose.
- A drain wait ends, or faults the cluster, within N x 2^K x (Bt + 1) cycles, with Bt the largest
  drain bound in ticks in force since it started.
- While a cluster has a lower in flight, its code is at least need(R) in the active table.
- While a cluster has a frequency raise in flight, the need of its payload in the active table is
  at most VL.

Ports and status
~~~~~~~~~~~~~~~~

Per-cluster ports have N entries. The sequencer ports are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 22 8 50

   * - Port
     - Type
     - Dir
     - Description
   * - ``cfg_i``
     - ``chb_dvfs_cfg_t``
     - in
     - Active DVFS settings
   * - ``target_ratio_i``
     - N x 8
     - in
     - Frequency targets, held by the limit controller between posts
   * - ``commit_pending_i``
     - 1
     - in
     - A commit of the operating-point table is pending in the register block
   * - ``commit_hold_o``
     - 1
     - out
     - A lower or a frequency raise is in flight, the register block defers the table commit
   * - ``hot_i``, ``critical_i``
     - N, N
     - in
     - Thermal caps per cluster
   * - ``ext_active_i``
     - 1
     - in
     - External throttle cap
   * - ``fault_clear_i``
     - N
     - in
     - Clears fault and stuck, one-cycle pulse
   * - ``freq_ratio_o``, ``freq_req_o``
     - N x 8, N
     - out
     - PLL request payload and request
   * - ``freq_lock_i``
     - N
     - in
     - PLL lock acknowledge, synchronized
   * - ``volt_target_o``, ``volt_slew_o``, ``volt_req_o``
     - N x 8, N x 3, N
     - out
     - Regulator request payload and request
   * - ``volt_done_i``
     - N
     - in
     - Regulator done acknowledge, synchronized
   * - ``status_o``
     - ``chb_dvfs_status_t``
     - out
     - Status fields below, also read by the power model, the droop sequencer and the limit
       controller

Entries for clusters at or above N read 0. The status fields are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``ratio[c]``
     - R
   * - ``vcode[c]``
     - VL, the voltage code of the power model
   * - ``busy[c]``
     - A request or a drain wait of the cluster is pending
   * - ``fault[c]``
     - Cluster fault, the safe ratio cap and a frequency clamp of the limit controller
   * - ``stuck[c]``
     - Stuck acknowledge, throttle level 7 in the droop sequencer
   * - ``timeout_pulse``
     - One cycle after any request times out
   * - ``fault_rise``
     - One cycle after any fault flag rises

Reset
~~~~~

Every register of the sequencer is reset with the block. After reset each cluster is idle with the
reset values above, both requests are low, ``freq_ratio_o`` is ``CFG.boot_ratio``,
``volt_target_o`` is ``CFG.boot_vcode`` and ``volt_slew_o`` is 0. An acknowledge still high after
reset is treated as described under handshakes, so it starts a drain wait at the first visit and
faults the cluster as stuck if it stays high until the drain wait expires. ``commit_hold_o`` is
low in reset, and the tick phase starts from 0.

Flop inventory
~~~~~~~~~~~~~~

The sequencer holds the state listed in the following table, for the product configuration
(N = 8, K = 5, W = 12). The control state of every cluster rotates past the engine, and each
rotation stage stores the complement of the stage behind it, so that the library flops with an
inverted output need no inverter between stages. The pin and status registers store the complement
of their value for the same reason, because their outputs drive ports.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - State held
     - Bits
     - Why
   * - Control state per cluster (state 3, E 12, retry, U)
     - 8 x 17
     - The engine reads and rewrites one cluster per cycle
   * - Requests, payloads and slew per cluster
     - 8 x 21
     - Ports, stable while a request is high, kept for the retry
   * - R and VL per cluster
     - 8 x 16
     - The other end of a transaction in flight, status and power model
   * - busy, fault, stuck and L per cluster
     - 8 x 4
     - Status, caps and the commit hold
   * - Pending fault clear per cluster
     - 8
     - A clear pulse waits for the next visit of its cluster
   * - One-hot visit ring, tick phase, warm-up
     - 8 + 5 + 2
     - One shared schedule and timebase for all clusters
   * - Timeout and fault-rise pulses
     - 2
     - Event pulses towards the register block
   * - Total
     - 489
     - ``make synth-units`` reports the flops of the hierarchical run
