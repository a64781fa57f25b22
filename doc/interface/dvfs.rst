DVFS sequencer
--------------

The DVFS sequencer (``chb_dvfs_seq``) moves every cluster between operating points with ordered
voltage and frequency transactions on three kinds of rail: the cluster rail, the four core rails fed
from it, and the PLL. A raise requests the cluster rail first, then the core rails, then the
frequency, and a lower requests the frequency first, then the core rails, then the cluster rail. One engine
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
     - A rule 4 lower, a rule 3 frequency raise or a rule 2 core step is in flight, including its
       retry (see table
       commit during a request)
   * - fault, stuck
     - 1, 1
     - 0, 0
     - Cluster fault and stuck acknowledge, cleared by firmware
   * - P\ :sub:`n`
     - 8 per core
     - ``CFG.boot_core_vcode``
     - Core payload, ``core_vtarget_o[n]``. The present code of core n once its done has come.
   * - O\ :sub:`n`
     - 8 per core
     - ``CFG.boot_core_vcode``
     - Old code of core n, the code it held before the step in flight or the step that timed out
   * - q\ :sub:`n`
     - 1 per core
     - 0
     - Core request, ``core_vreq_o[n]``
   * - u\ :sub:`n`
     - 1 per core
     - 0
     - Core n may be anywhere between O\ :sub:`n` and P\ :sub:`n` after a timeout
   * - cause\ :sub:`n`
     - 1 per core
     - 0
     - Core n caused the latest timeout, fault or stuck acknowledge of its cluster

The settings are the active copies of the DVFS registers. The source target S of a cluster is
``target_ratio_i[c]``, which the limit controller holds between its posts, so the sequencer keeps
no copy of it.

Visit schedule
~~~~~~~~~~~~~~

Let N be ``CFG.num_clusters`` (8 in the product, and at least 2). Cluster c is visited in every cycle t with
t >= 2 and t mod N = c, counting cycles from 0 in the first cycle after reset. Nothing is visited in
cycles 0 and 1, so the synchronized acknowledges are valid before the engine first looks at them. A
visit in cycle t takes the acknowledges, ``commit_pending_i`` and ``epoch_last_i`` of cycle t and
every other input of cycle t - 1, which are the active settings (the table bank included), the
source target, ``hot_i``, ``critical_i``, ``ext_active_i`` and the fault clears. It loads its
results on edge t, so a request, payload or status field of cluster c changes only in cycle t + 1
of one of its visits.

The state of a cluster changes only on the edges of its own visits, so the engine reads it one
cycle early. In cycle t - 1 it forms the effective target, the table lookup, the core targets and
bounds and every comparison that the decision rules need, and registers them. In cycle t it handles
the acknowledges and the timer and chooses the rule. The lookup and the decision are therefore
never on one path.

A table-bank commit that takes effect on edge t - 1 leaves the visit in cycle t with the lookups
of the old bank, so that visit raises no request. It takes none of rules 1 to 4 and raises no
retry. A drain wait that sees its acknowledge low ends as at any other visit when no retry is
pending, and the cluster is ready from its next visit. With a retry pending the drain wait restarts
instead, with E cleared, and the retry is decided at the next visit, where an acknowledge that is
high again keeps the new wait running. Fault clears, acknowledges, timeouts and expiries are
handled as at any other visit. Epoch cycles count from reset like t, so in the product this is
only ever the visit of cluster 0 in cycle 0 of an epoch.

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
following table that apply in cycle t - 1.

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
source target at the next visit. A change of ``target_ratio_i[c]`` in cycle t - 1 of a visit is
used at that visit, and a change in the visit cycle itself at the next visit.

Operating-point table
~~~~~~~~~~~~~~~~~~~~~

The table holds 16 entries (``OP_RATIO[i]``, ``OP_VCODE[i]``). The code needed by a ratio x,
need(x), is ``OP_VCODE[i]`` of the smallest index i < 15 with ``OP_RATIO[i]`` >= x, and
``OP_VCODE[15]`` when there is none. The table is read afresh at every visit, so a change is used
from the first visit whose cycle t - 1 follows the boundary that makes it active. One lookup is
made per visit.

Firmware must keep both columns in non-descending order, so that need(max(a, b)) is the larger of
need(a) and need(b). The decisions below rely on this, and the ordering invariants hold only for
such a table.

Core rails
~~~~~~~~~~

Core n belongs to cluster n / M, with M = ``CFG.num_cores / CFG.num_clusters`` cores per cluster (4
in the product). Each core has a signed trim t\ :sub:`n` (``CORE_TRIMn``, -8 to 7 codes), and the
cluster rail has a dropout D (``DVFS_DROPOUT``, 0 to 63 codes), which is common to every cluster.
Both are table-bank settings and commit with the operating-point table. Core n needs
need(x) + t\ :sub:`n` at ratio x.

The bounds of core n are lo\ :sub:`n` = min(O\ :sub:`n`, P\ :sub:`n`) and hi\ :sub:`n` =
max(O\ :sub:`n`, P\ :sub:`n`). While q\ :sub:`n` or u\ :sub:`n` is set, the core may be anywhere
between them. Otherwise O\ :sub:`n` equals P\ :sub:`n` and the core is exactly at P\ :sub:`n`.
P\ :sub:`n` is the present code of the core that status, firmware and the power model see. It is
the code the core has reached once its done has come, and q\ :sub:`n` and u\ :sub:`n` tell
whether it has, so no other copy of the code is held.

At a visit with the effective ratio X of the decisions below, the target of core n is
c\ :sub:`n` = need(X) + t\ :sub:`n`, limited to 0 to 255. A core is settled when u\ :sub:`n` is
clear and P\ :sub:`n` equals c\ :sub:`n`. The rail target is

V = min(255, max(need(X), max over the cores of the cluster of max(c\ :sub:`n`, hi\ :sub:`n`) + D))

so the rail keeps the dropout above every core, including a core that is still to be lowered, and
never falls below the table need of the cluster. A core step gives every core that is not settled
the payload c\ :sub:`n`, or max(c\ :sub:`n`, hi\ :sub:`n`) when u\ :sub:`n` is set, sets
O\ :sub:`n` to lo\ :sub:`n` and raises q\ :sub:`n`. Settled cores take no part. An uncertain
core therefore steps to a code at or above its higher bound first, so that O\ :sub:`n` and the new
payload bound it exactly even if the step times out, and it is lowered by a later step if its
target is below that code.

Firmware must keep need(x) + t\ :sub:`n` + D at most 255 for every table entry and core. Where it is
not, the rail may go to 255, no core is stepped above 255 - D and the frequency is not raised to a
ratio that the rail and the cores cannot carry, so the cluster stays below its target.

Decisions
~~~~~~~~~

A cluster is ready at a visit when no request of its own is high (cluster rail, any core rail or
PLL), no drain wait or retry is pending, and every synchronized acknowledge of the cluster is low
(``volt_done_i``, ``freq_lock_i`` and the ``core_vdone_i`` of its cores). A cluster with stuck set is
also ready while only its regulator done and core dones are high, provided T is below R and the
visit does not clear stuck, and it then takes rule 3. A done stuck high therefore cannot hold a
faulted cluster above the safe ratio. Let X be T when F is set and max(R, T) otherwise, and the core
targets c\ :sub:`n` and the rail target V as given under core rails. A ready cluster takes the first
rule of the following table that holds.

.. list-table::
   :header-rows: 1
   :widths: 6 44 50

   * - Rule
     - Condition
     - Action on edge t
   * - 1
     - F is clear and VL < V
     - Voltage request to V, a raise
   * - 2
     - F is clear, T is not below R, some core is not settled, every payload of the step is at
       most VL - D, and either ``commit_pending_i`` is low or the step restores a need
     - Core step
   * - 3
     - T is below R, or T is above R with need(T) <= VL, need(T) + t\ :sub:`n` <= lo\ :sub:`n` and
       need(T) + t\ :sub:`n` + D <= VL for every core of the cluster and ``commit_pending_i`` low
     - Frequency request to T
   * - 4
     - F is clear, T equals R, every core is settled, VL > V or U is set, and ``commit_pending_i`` is
       low
     - Voltage request to V, a lower
   * - 5
     - none of the above
     - No request

A core step restores a need when T equals R, some core of the cluster has c\ :sub:`n` above
lo\ :sub:`n` and ``epoch_last_i`` is low. It can start while a table commit is pending because it
only follows a bank that is already active (see table commit during a request).

A voltage request drives ``volt_target_o[c]`` with its code and ``volt_slew_o[c]`` with
``VOLT_SLEW``, raises ``volt_req_o[c]`` and clears E. A core step is described under core rails,
and it also clears E. A frequency request drives ``freq_ratio_o[c]`` with T, raises
``freq_req_o[c]`` and clears E. Payloads stay unchanged until the next request of the same rail. A
frequency lower needs no voltage check, because it only adds margin. A faulted cluster lowers its
frequency even when a table commit has raised the need above its voltages, and it issues no
request on the cluster rail or a core rail. The cluster rail and the core rails are lowered only
while the frequency is at its target, whether that target was reached by a frequency lower or by a
raise that a cap cut short, so the rails follow the running ratio down. A cap that arrives during a
core step therefore lowers the frequency as soon as the step has drained, and the cores then step
once, to their need at the capped ratio. A target that changes while a transaction runs is taken up
at the next ready visit.

For example, cluster 1 runs at ratio 20 with need(20) = 100, trims 0, -4, 2 and 0, D = 10, cores
at 100, 96, 102 and 100 and the rail at 112. A raise to ratio 24 with need(24) = 110 requests the
rail to 122 (rule 1), then one core step to 110, 106, 112 and 110 (rule 2), then the frequency to
24 (rule 3). A lower back to 20 requests the frequency first, then a core step back to 100, 96, 102
and 100, then the rail to 112 (rule 4).

Handshakes
~~~~~~~~~~

Every rail uses the four-phase handshake given with the top-level ports. At most one transaction
of a cluster is in flight at a time, a cluster rail request, a PLL request or one core step, and
the core step is the only one that raises several requests. At a visit with a request high, the acknowledge is checked before the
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

The cores of a core step complete on their own dones. At a visit during a core step, every core
n with q\ :sub:`n` set whose ``core_vdone_i[n]`` is high completes. q\ :sub:`n` falls on edge t,
O\ :sub:`n` takes P\ :sub:`n` and u\ :sub:`n` clears. The step completes at the visit at which
its last q\ :sub:`n` falls by a done, which clears retry. A step whose remaining requests fall by a
timeout follows the timeout rules below, so the first timeout sets retry and the second faults the
cluster, and neither that visit nor the drain wait after it clears retry or L. A core whose done has
come waits with its request low for the others, and its done may fall in the meantime.

After a request falls, whether by acknowledge or by timeout, the cluster waits for the acknowledge
of that rail to be low (the drain wait) and E is cleared on the same edge. After a core step, or a
core step that timed out, the drain wait lasts until every ``core_vdone_i`` of the cluster is low. At the first visit that
sees it low the drain ends. Without a pending retry the cluster is then handled at the same visit as
one with no request and no drain wait, so it is ready unless its other acknowledge is high. A
pending retry is raised again at that visit when it still holds. A retried voltage request still
holds when F is clear, its code is at least need(R) and at least min(255, hi\ :sub:`n` + D) for every
core of the cluster, in the active table bank. A retried frequency request still holds when
its ratio is below R, or the need of its ratio is at most VL and need(ratio) + t\ :sub:`n` <=
lo\ :sub:`n` and need(ratio) + t\ :sub:`n` + D <= VL for every core of the cluster. A retried core step raises q\ :sub:`n` again for every
core of the cluster with u\ :sub:`n` set, with its payload unchanged, and always holds, because a
core step cannot fault its own cluster before its second timeout and the table and trims cannot
change while it is in flight. A retry keeps the payload of the first
attempt and clears E. A retry that no longer holds is dropped, and the cluster is ready from its
next visit.

An acknowledge that is high at a visit of a cluster with no request high and no drain wait (after
reset, a double acknowledge or a spurious one) starts a drain wait on that rail, in the order
cluster rail, core rails, PLL when several are high. No request is raised until it falls.

Timeouts, retry and drain
~~~~~~~~~~~~~~~~~~~~~~~~~

A wait is checked against its bound B, given in visits in the following table and evaluated at
every tick visit with the settings active in cycle t - 1. At a tick visit in which the awaited event has not
happened, the wait expires when E x 2^K >= B or E = 2^W - 1, and otherwise E increases by one.
Other visits leave E unchanged. The acknowledge is checked at every visit.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Wait
     - Bound B in visits
   * - Voltage request
     - ``VOLT_TIMEOUT`` + (S << ``volt_slew_o[c]``), with S = \|``volt_target_o[c]`` - VL\|, or
       S = 255 while U is set
   * - Frequency request
     - ``PLL_TIMEOUT``
   * - Core step
     - ``CORE_TIMEOUT`` + (G << ``CORE_SLEW``), with G the largest \|P\ :sub:`n` - O\ :sub:`n`\|
       over the cores of the cluster whose q\ :sub:`n` is set at that tick visit
   * - Drain wait
     - ``DRAIN_TIME``, after any of the three

Let Bt = min(ceil(B / 2^K), 2^W - 1), the bound in ticks. A wait that starts on edge t expires at
the (Bt + 1)-th tick visit after cycle t. A request that times out is therefore high for more than
N x 2^K x Bt cycles and for at most N x 2^K x (Bt + 1) cycles, so a timeout is exact to within one
tick and never early. In the product B is at most 98,175 visits and Bt at most 3,068 ticks, so the
limit of 2^W - 1 ticks is never reached.

A commit can change a timeout setting while a wait runs. The wait is then checked against the new
bound from the first tick visit whose cycle t - 1 follows the commit, and E is not restarted. Its length still lies within the limits
above when Bt is taken as the smallest bound in force since the wait started for the lower limit
and as the largest one for the upper limit. A wait whose E x 2^K is at or above its new bound B
expires at the next tick visit. The bound of a core step also falls when the core with the largest step
completes, because G is taken afresh at every tick visit over the cores still requesting, and the
same limits then hold for the remaining cores. The wait bound of each core request is therefore the
bound of its own step, whichever cores complete first.

A request that expires falls on edge t, ``status_o.timeout_pulse`` is high in cycle t + 1, and the
rail is taken to be anywhere between its old and new point. A voltage timeout sets VL to
min(VL, ``volt_target_o[c]``) and sets U. A frequency timeout sets R to max(R, ``freq_ratio_o[c]``). A core step that
expires lowers every q\ :sub:`n` still set and sets u\ :sub:`n` of those cores, which keep
O\ :sub:`n` and P\ :sub:`n` as their bounds. The first timeout sets retry. A timeout with retry
already set clears it and faults the cluster. The drain wait follows in both cases. The cause bits
of the cluster are loaded on the same edge, with the cores whose requests fell by the timeout, or
with 0 when the cluster rail or the PLL timed out.

A drain wait that expires with an acknowledge still high faults the cluster and sets stuck, clears
retry and ends the wait. The cause bits are loaded with the cores whose done is still high after a
core step, or with 0 after a cluster rail or PLL request. The next visit starts a new drain wait,
unless it lowers the PLL past a stuck regulator or core done as described under the decisions. ``status_o.stuck[c]`` makes the
droop sequencer request level 7 for the cluster.

Faults
~~~~~~

A faulted cluster has ``status_o.fault[c]`` high and T at most ``SAFE_RATIO``. It issues no request
on its cluster rail or its core rails. ``SAFE_RATIO`` must be safe at every voltage that the rail
and the core rails of the cluster can hold. It still issues frequency requests by rule 3, so it falls to the safe ratio whatever its
voltage and keeps retrying while its PLL does not lock. ``status_o.fault_rise`` is high in
cycle t + 1 when the fault flag of any cluster rises on edge t.

A pulse on ``fault_clear_i[c]`` is held until the next visit of the cluster whose cycle t - 1 is at
or after the pulse, so a pulse in cycle t - 1 of a visit applies at that visit and a pulse in the
visit cycle at the next one. The visit clears fault, stuck and the cause bits of the cluster before
anything else, and events of the same visit can set them again, so a stuck acknowledge that is
still high sets stuck again when the next drain wait expires. When a clear and a new fault meet in
one visit, the fault flag stays high and ``fault_rise`` does not pulse, so firmware reads
``DVFS_FAULT`` after its clear to see whether the cluster is still faulted. VL, U, R and every u\ :sub:`n` keep
the uncertainty of a timeout until a later acknowledge completes a request on that rail.

Table commit during a request
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request cannot be withdrawn once it is raised. Three transactions are decided on the table bank
(the operating-point table, the trims and D) and would break an ordering invariant if a new bank
became active while they ran: a rail lower (rule 4), which takes the rail down to the old need, a
frequency raise (rule 3 with T above R), which takes the cluster to a ratio whose old needs the
rail and the cores meet, and a core step (rule 2), whose payloads lie between the old need of the
ratio and the rail less the old D. The register block and the sequencer therefore keep the table
bank unchanged while any of them is in flight. Cluster rail raises and frequency lowers only raise
the margin, so they run across a table commit.

Cluster c has such a transaction in flight (L set) from the edge that raises it until the edge on
which it completes by acknowledge (for a core step, the visit at which its last core completes),
or on which its second timeout faults the cluster, or on which a pending retry is dropped or its
drain wait expires. The first timeout does not clear L, because the retry belongs to the same
transaction. While ``commit_pending_i`` is high no cluster starts a rail lower, a frequency raise
or a core step, except a core step that restores a need, and a retry of one already in flight is
still raised. ``commit_hold_o`` is high in every cycle in which any cluster has L set.

``commit_pending_i`` is the pending commit of the operating-point table in the register block, and
``commit_hold_o`` holds back that commit only (see the settings commit of the register block). The
table commit is made on the edge that ends cycle 319 only when ``commit_hold_o`` is low in that
cycle, and otherwise it stays pending to a later boundary. ``epoch_last_i`` is high in cycle 319.
L is registered and cannot hold back a commit on the edge that sets it, so no step that restores a
need starts in that cycle.

A step that restores a need is held like every core step, so a pending commit waits for it. After
it the cores are at their targets at the running ratio, and the cluster starts no further such
step until the bank changes or its fault is cleared. Every other held transaction waits while a
commit is pending. The wait is therefore bounded by the lifetime (request, timeout, drain, retry,
second timeout) of the held transactions in flight when ``COMMIT`` is written and of at most one
restoring step per cluster, and one epoch.

Rule 1 raises the rail, and rule 2 the cores, at the first visits that read the new bank if it
needs it, before any frequency raise. A trim or dropout commit therefore never meets a core step in
flight, and its outcome is the same as that of a table commit. A trim or table commit that raises a
need at the running ratio of a cluster with T equal to R raises the rail and then the cores at the
first visits that read the new bank, whether or not a further commit is pending.

A cluster with T above R steps its cores to need(T) + t\ :sub:`n` instead, and that step does not
restore a need. A further commit written before the step starts therefore keeps the cores below
need(R) + t\ :sub:`n` until the boundary that makes it, which can be as long as one held
transaction and one epoch. Firmware must not write a table-bank commit while one that raises a
need is still being followed.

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
- At most one transaction of a cluster is in flight, and a cluster rail or PLL request is never
  high together with a core request of the cluster.
- A frequency raise that rises on edge t has need(ratio) + t\ :sub:`n` <= lo\ :sub:`n` for every
  core n of the cluster, in the table bank of cycle t.
- A core request that rises on edge t has a payload of at least min(255, need(R) + t\ :sub:`n`)
  and at most VL - D, in the table bank of cycle t.
- A cluster rail request that rises on edge t has a code of at least min(255, hi\ :sub:`n` + D)
  for every core n of the cluster, in the table bank of cycle t.
- A request never stays high for more than N x 2^K x (Bt + 1) cycles, with Bt the largest bound
  in force since it rose.
- A drain wait ends, or faults the cluster, within N x 2^K x (Bt + 1) cycles, with Bt the largest
  drain bound in ticks in force since it started.
- While a cluster has a lower in flight, its code is at least need(R) in the active table.
- While a cluster has a frequency raise in flight, the need of its payload in the active table is
  at most VL.
- While a cluster has a core step in flight, every payload of the step is at least
  min(255, need(R) + t\ :sub:`n`) and at most VL - D in the active table bank.

Each core request also follows the four-phase handshake, checked per core: it rises only while its
synchronized done is low, its payload is stable while it is high, and it falls within the bound of
its step.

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
   * - ``trim_cluster_o``
     - log2 N
     - out
     - Cluster whose trims are read in the next cycle, which is the cluster visited two cycles later
   * - ``trim_i``
     - M x 4
     - in
     - Active trims t\ :sub:`n` of the cluster named by ``trim_cluster_o`` in the cycle before
   * - ``target_ratio_i``
     - N x 8
     - in
     - Frequency targets, held by the limit controller between posts
   * - ``commit_pending_i``
     - 1
     - in
     - A commit of the operating-point table is pending in the register block
   * - ``epoch_last_i``
     - 1
     - in
     - Cycle 319 of the epoch, in which a table commit can be made
   * - ``commit_hold_o``
     - 1
     - out
     - A rail lower, a frequency raise or a core step is in flight, the register block defers the
       table commit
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
   * - ``core_vtarget_o``, ``core_vreq_o``
     - C x 8, C
     - out
     - Core regulator request payload and request, C = ``CFG.num_cores``
   * - ``core_vdone_i``
     - C
     - in
     - Core regulator done acknowledge, synchronized
   * - ``code_cluster_o``
     - log2 N
     - out
     - Cluster whose pin and status registers load on the edge that ends the cycle
   * - ``code_payload_o``
     - M x 8
     - out
     - Core codes P\ :sub:`n` that those registers load, in every cycle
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
   * - ``core_vcode[n]``
     - P\ :sub:`n`, the present code of core n and its voltage code in the power model
   * - ``core_req[n]``
     - q\ :sub:`n`
   * - ``core_uncertain[n]``
     - u\ :sub:`n`
   * - ``core_cause[n]``
     - cause\ :sub:`n`
   * - ``timeout_pulse``
     - One cycle after any request times out
   * - ``fault_rise``
     - One cycle after any fault flag rises

Reset
~~~~~

Every register of the sequencer is reset with the block. After reset each cluster is idle with the
reset values above, every request is low, ``freq_ratio_o`` is ``CFG.boot_ratio``,
``volt_target_o`` is ``CFG.boot_vcode``, ``volt_slew_o`` is 0, every core request is low and
every ``core_vtarget_o`` is ``CFG.boot_core_vcode``. An acknowledge still high after
reset is treated as described under handshakes, so it starts a drain wait at the first visit and
faults the cluster as stuck if it stays high until the drain wait expires. ``commit_hold_o`` is
low in reset, and the tick phase starts from 0.

Flop inventory
~~~~~~~~~~~~~~

The sequencer holds the state listed in the following table, for the product configuration
(N = 8, K = 5, W = 12, four cores per cluster). The control state of every cluster rotates past
the engine, and each rotation stage stores the complement of the stage behind it, so that the
library flops with an inverted output need no inverter between stages. The pin and status
registers store the complement of their value for the same reason, because their outputs drive
ports. P\ :sub:`n`, q\ :sub:`n`, u\ :sub:`n` and cause\ :sub:`n` are held in the pin and status
registers of their cluster, because ports and status show them for every core in every cycle.
O\ :sub:`n` is read only by the engine, so it rides on the ring with the control state and needs
no select. A falling flag per core, also on the ring, records that O\ :sub:`n` is above
P\ :sub:`n`, so that lo\ :sub:`n` and hi\ :sub:`n` are read through a multiplexer instead of a
comparator.

The look-ahead stage reads the control state one ring stage behind the head and the pin and status
registers through a select with the visit of the next cycle. It registers what the visit needs
from that cycle: a copy of the pin and status fields that the visit keeps or rewrites, the values
that a request loads (T, the rail target V, ``VOLT_SLEW`` and the step payload of each core), and
the outcome of every comparison as a flag. The copy costs fewer cells than a second select of the
pins in the visit cycle. The flags are the settled and falling state of each core in a step, the
conditions of rules 1 to 4 less the inputs of the visit cycle, whether a pending retry still holds,
the expiry and tick of the wait, the fault clear and the commit on the edge before the visit.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - State held
     - Bits
     - Why
   * - Control state per cluster (state 3, E 12, retry, U, O\ :sub:`n` and falling of four cores)
     - 8 x 53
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
   * - P\ :sub:`n` and q\ :sub:`n` per core
     - 32 x 9
     - Core ports, stable while a request is high, kept for the retry
   * - u\ :sub:`n` and cause\ :sub:`n` per core
     - 32 x 2
     - Status
   * - One-hot visit ring, tick phase, warm-up
     - 8 + 5 + 2
     - One shared schedule and timebase for all clusters
   * - Timeout and fault-rise pulses
     - 2
     - Event pulses towards the register block
   * - Copy of the pins and status of the cluster visited next (payloads and slew 19, R and VL 16,
       fault, stuck and L 3, P\ :sub:`n`, q\ :sub:`n`, u\ :sub:`n` and cause\ :sub:`n` 44)
     - 82
     - Look-ahead, the values that the visit keeps
   * - T, V and ``VOLT_SLEW``
     - 8 + 8 + 3
     - Look-ahead, the payloads of a frequency or voltage request
   * - Step payload, settled and falling per core of the cluster visited next
     - 4 x 10
     - Look-ahead, the payloads and flags of a core step
   * - Rule, retry, expiry, tick, fault clear and commit flags
     - 11
     - Look-ahead, the outcome of every comparison of the visit
   * - Total
     - 1,281
     - ``make synth-units`` reports the flops of the hierarchical run
