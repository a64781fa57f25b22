=============
Design Review
=============

.. sectnum::

Findings
========

The plan was worked through independently of its writing, before any RTL existed, using concrete
cases (operations meeting on one state, limits, errors and resets in mid-operation) and recomputed
budgets. Every finding below was shown with a failing case, and the plan was fixed before its RTL
was written. The following table gives each finding with the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-01
     - SUB with r = -307/1024. Taking r2 as the low five bits of a negative r gives r2 = +13/1024,
       the sb form of the co-transformation no longer holds and the result is 108 ulp off. The
       r1 = 0 bypass never fires.
     - high
     - r1 is r rounded toward zero to a multiple of 1/32, so r2 lies in (-1/32, 0].
     - ``test_lns_unit.test_db_exhaustive`` and ``test_lns_unit.test_directed`` (r = -307/1024
       and the other edges), ``make bench-lns``
   * - DR-02
     - An emergency code present for one cycle. The output took the force for one edge, but the
       droop level loaded 7 one edge later through a registered event, so the port ran 7, 0, 7 and
       clock stretch dropped mid-droop.
     - high
     - The droop level loads 7 from the same comparator outputs on the same edge as the output
       register.
     - ``test_fast_path.EmergencyPulses`` on every channel, ``make top-control``, and the emergency
       latency proof ``fastpath:prove`` of ``make formal``
   * - DR-03
     - External throttle at level 6 released, or thermal critical cleared. The port code was the
       maximum of the sources, so all 32 cores fell 6/8 in one cycle, eight clusters stepping in
       the same slot.
     - high
     - Every throttle source is a level request into the droop sequencer, which alone releases, one
       step per slot. The invariant is stated on the ports.
     - ``test_fast_path.ReleaseEachSource``, ``make top-control``, and the release rule proof
       ``fastpath:prove`` of ``make formal``
   * - DR-04
     - The activity count of a 1 us window already scales with f, and the model multiplied by the
       ratio again. From ratio 30 to 24 the modelled power dropped to 0.64 while real power fell to
       0.8, so real power settled 25% over the limit.
     - high
     - Activity is events per core cycle, the epoch count carries f, and the ratio does not enter
       the dynamic term again. The plant generates events per core cycle.
     - ``test_power.PowerPlantTest`` at ratios 20 and 32, ``make top-control``
   * - DR-05
     - With log f re-derived from the applied integer ratio and rounded down, steps smaller than
       one ratio were lost and the round trip was biased down. The long average stalled 3.5% under
       the limit or limit-cycled.
     - high
     - log f per cluster is controller state, and the posted ratio is its antilog rounded to
       nearest.
     - ``test_closed_loop.ClosedLoopStepTest``, ``make top-loop``
   * - DR-06
     - A current-capped cluster was the only unclamped cluster and received the whole returned
       pool, so its frequency rose while over the current limit.
     - high
     - A current-limited cluster counts as clamped, and the current cap is applied last.
     - ``test_limit.LimitCurrentTest``, ``make top-epoch``
   * - DR-07
     - Thermal critical posted the safe ratio to DVFS, and the next limit target replaced it, so a
       critical cluster was raised every epoch. Manual targets met the same race.
     - high
     - The DVFS effective target is recomputed on every visit from the source target limited by
       fault, critical, external and hot caps, which are states.
     - ``test_dvfs.CriticalCapsTarget`` and ``test_limit.LimitCapsTest``
   * - DR-08
     - A voltage request timed out and was raised again, and the late done of the first request was
       taken for a later request to another code, so a frequency raise went out while the rail was
       low. A stale done after reset did the same.
     - high
     - Four-phase handshake, a drain wait for the acknowledge low before a retry, and after a
       timeout the rail is taken to be anywhere between the old and the new point.
     - ``test_dvfs.RegulatorLateDoubleAfterReset`` and ``test_dvfs.TimeoutRetryFault``,
       ``make top-control``
   * - DR-09
     - Firmware raised an operating point's voltage while a raise to that ratio was in flight, and
       the frequency request then broke the ordering against the active table.
     - medium
     - The active table is checked on every visit and before every frequency request, and a voltage
       raise comes first whenever the present voltage is short.
     - ``test_dvfs.OpTableRewrittenMidTransaction``, ``make top-control``
   * - DR-10
     - The unit budgets added to 39,000 cells, not 38,000, leaving 2.5% reserve while each unit
       could overrun by 20%.
     - medium
     - Budgets rebuilt to 36,500 cells with 3,500 in reserve, and a unit is redesigned when its
       overrun exceeds what is left of the reserve.
     - ``make synth-units``, cells per unit in the README. The budgets are missed (README, known
       issues).
   * - DR-11
     - 256 event counters of 12 bits with a 96-bit read mux and engine came to 13k to 17k cells
       against a budget of 10,000.
     - high
     - The engine visits each core every 32 cycles, so counters are 8 bits with 24-bit partial
       sums, and rarely loaded banks use clock gates.
     - ``make synth-units``. The accumulator misses its budget (README, known issues).
   * - DR-12
     - Full duplicate shadow copies, 41-bit droop log entries and the operand store came to about
       49k to 51k cells. A 41-bit entry also cannot be read through one 32-bit register.
     - high
     - Clock-gated register banks instead of a hold mux per bit, a trimmed settings list, and 32-bit
       droop log entries.
     - ``make synth``. The block misses 40,000 cells (README, known issues).
   * - DR-13
     - Averaging in the 10-bit fraction loses updates below half an ulp, which leaves an error floor
       of 1.1% at alpha = 1/32 and up to 2.7% where sb misrounds.
     - medium
     - The averages carry 6 extra fraction bits through MUL and ADD.
     - ``test_limit.LimitAverageTest`` and ``test_limit_ctrl.test_average_converges`` (unit)
   * - DR-14
     - Saturating energy counters stop after about 80 days at 40 W per cluster.
     - medium
     - Energy counters wrap.
     - ``test_telemetry.test_energy_wrap`` (unit)

Second review
=============

A second reading of the plan against the requirements found the cases below. Each held for the
plan as written, and the plan was changed as shown. The following table gives each finding with
the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R2-1
     - Cluster 0 with weight 0.05 is held at its minimum frequency and draws 15 W against a 5 W share
       of a 100 W limit. The other clusters settle at their shares, so the die settles at 110 W and
       no term corrects the excess, because only unused share entered the pool.
     - high
     - The pool may go negative. A cluster over its share that cannot go lower (minimum frequency or
       manual mode) adds its excess as a negative amount, which the unclamped clusters absorb by
       weight.
     - ``test_closed_loop.ClosedLoopPoolTest``, ``test_closed_loop.ClosedLoopPoolCappedTest`` and
       ``test_limit_ctrl.test_pool_overdrawn_cluster`` (unit)
   * - R2-2
     - Firmware writes the leakage offset, a boundary passes, then it writes the temperature
       coefficient. For an epoch the model uses the new offset with the old coefficient and computes
       512 W of die leakage instead of 32 W.
     - high
     - A commit bit. Programming copies are copied to the active copies only at a boundary at which
       firmware has set CTRL.COMMIT, and the copy clears it.
     - ``test_regs.ShadowCommit``, ``test_power.PowerCommitTest`` and ``test_limit.LimitCommitTest``
   * - R2-3
     - A thermal filter with no fraction bits stops short of its input. At k = 4 with y = 795 and the
       sensor at 810, (810 - 795) >> 4 = 0, so y never reaches the critical threshold of 800.
     - high
     - The filter state holds 7 fraction bits and is rounded to a whole code before it is compared
       with the thresholds.
     - ``test_fast_path.ThermalSlowApproach``
   * - R2-4
     - Regulator and PLL acknowledges from other clock domains reached several DVFS state bits
       directly, so a done in the setup window could split the sequencer's decision.
     - high
     - Every lock and done acknowledge is declared asynchronous and passes through a two-flop
       synchronizer, and the platform holds it until the request falls.
     - ``test_dvfs.AsyncAcknowledgePhase``
   * - R2-5
     - A lock acknowledge that sticks high after a completed request blocks every later request on
       that rail, with no timeout and no fault, so a critical cluster stays at its old ratio.
     - high
     - The drain timer runs after every request falls. If it expires with the acknowledge still
       high, the cluster is faulted, marked stuck and held at full issue throttle.
     - ``test_dvfs.StuckAcknowledge``

Review of the revised plan
==========================

The plan was revised to bring the block under its cell limit and to add telemetry (flat
synthesis, a smaller power model store, a negative pool, the DVFS timebase and stuck acknowledge,
thermal fraction bits, telemetry and the commit bit). Cases were worked through the revised plan
independently of the revision. The following table gives each finding with the test that covers
it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-15
     - Budget 64 W, equal weights, clusters 0 to 5 at minimum frequency drawing 12 W each. The pool
       is -24 W, clusters 6 and 7 get -4 W each while drawing 2 W, and a law that takes the log of
       the magnitude raises their frequency by 19%. A budget of exactly zero has no log.
     - high
     - A cluster whose budget after the split is zero or negative goes to its minimum frequency
       without the law. The design already did this, and the tests below confirm it.
     - ``test_limit_ctrl.test_negative_budget_to_minimum`` and
       ``test_limit_ctrl.test_zero_budget_to_minimum`` (unit),
       ``test_closed_loop.ClosedLoopNegativeBudgetTest``, ``test_limit.LimitZeroBudgetTest``
   * - DR-16
     - A published set of cluster powers overwritten mid-stage would let the limit stage mix two
       epochs (the pool from 10 W, the law from 25 W), depending on arbitration gaps.
     - medium
     - Cluster and die powers are published together at the boundary and hold for the next epoch.
       The reworked power sequencer keeps this, and an assertion checks it.
     - ``test_publish.PublishedPowersHoldTest`` and the assertion ``a_powers_change_at_boundary``
       of ``chb_top`` in every top-level test
   * - DR-17
     - All 8 clusters end a droop in cycle t and restart in cycle t + 4. Clusters 4 to 7 lose their
       waiting records in one cycle, and a drop counter that adds 1 loses three events without
       trace.
     - medium
     - The aggregator reports the number of records it loses in each cycle (``rec_lost_o``), and the
       drop counter adds it together with the record refused by a full log.
     - ``test_telemetry.LogRestartInHandOver``, ``test_telemetry.LogDropInterrupt``,
       ``test_margin_agg.test_restart_loses_waiting_records``,
       ``test_margin_agg.test_restart_offsets`` and ``test_telemetry.test_lost_records`` (unit)
   * - DR-18
     - Thermal filter with 7 fraction bits at k = 7 and a steady code at the critical threshold
       (900). y stalls at 899.008, rounds to 899, and critical never sets.
     - medium
     - Rising filter steps are rounded up and falling steps rounded down, so y reaches a steady
       input exactly for every k.
     - ``test_thermal.test_steady_at_set_thresholds`` (unit),
       ``test_fast_path.ThermalSteadyEveryShift``
   * - DR-19
     - Cluster 2 lowers its rail from 120 to 100 for ratio 30 while a commit raises ratio 30's need
       to 110. The request in flight cannot be withdrawn, and ratio 30 runs below its table voltage.
     - medium
     - While a commit is pending no voltage lower starts, and the commit waits for the first
       boundary with no lower in flight.
     - ``test_dvfs.OpTableCommitDuringLower``, ``test_dvfs.test_commit_during_lower`` (unit)

Review of the telemetry specification
=====================================

The telemetry section and the register block rules it depends on were read independently of
their writing, with only the requirements and the specification. The following table gives each
finding with the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RV-1
     - Cluster 2 moves from ratio 30 to 20 and starts a voltage lower to code 50. Firmware commits a
       table in which ratio 20 needs 60. The commit rule of the register block made the new table
       active at the next boundary while the rail was still falling to 50.
     - high
     - The commit is held at a boundary while a voltage lower is in flight, and a lower ends with
       its done, its second timeout or a fault, so a faulted cluster never holds a commit.
     - ``test_dvfs.OpTableCommitDuringLower``
   * - RV-2
     - Firmware commits group A, and while the commit is held it writes half of group B. The next
       boundary would make A and half of B active.
     - medium
     - A write of a programming copy while ``COMMIT`` reads 1 joins the pending commit, and
       firmware waits for ``COMMIT`` to read 0 before it writes the next group.
     - ``test_regs.WriteJoinsPendingCommit``
   * - RV-3
     - ``IRQ_STATUS`` and ``IRQ_ENABLE`` were given as bits 11:0, so the two telemetry sources at
       bits 12 and 13 could be neither enabled nor seen.
     - medium
     - Both fields are bits 13:0.
     - ``test_telemetry.LogLevelInterrupt``, ``test_telemetry.LogDropInterrupt``
   * - RV-4
     - The telemetry drop counter added the aggregator's lost-record count, which the aggregator
       did not define.
     - medium
     - ``rec_lost_o`` is specified with the aggregator, counted in the start cycle of the new event.
     - ``test_margin_agg.test_restart_offsets`` (unit)
   * - RV-5
     - A pop whose access phase is stretched across a reset would remove an entry from a log that
       reset had emptied, and the count would underflow.
     - medium
     - A transfer whose setup phase falls in reset, or that is in progress when reset is asserted,
       completes with PSLVERR and has no effect.
     - ``test_reset.TransferAcrossReset``, ``test_reset.FirstCycleOutOfReset``,
       ``test_regs.test_pready_after_reset`` (unit)
   * - RV-6
     - The update cycle of an energy counter was not given, so a read meeting the update could not
       be placed.
     - low
     - Counter ``n`` is updated on the edge that ends cycle ``n + 3`` of the epoch while the limit
       stage leaves the converter free.
     - ``test_telemetry.EnergyCarryAndUpdateCycle``
   * - RV-7
     - A negative published power had no stated energy outcome.
     - low
     - The sign is not used, so the magnitude is added.
     - ``test_spec_dvfs.EnergyOfNegativePower``, ``make top-spec``
   * - RV-8
     - A record meeting a full log in the setup phase of a pop could be read as dropped or as
       written.
     - low
     - An entry is removed only in the access phase of a pop, so that record is dropped.
     - ``test_telemetry.LogPopMeetsWrite``

Review of the area changes
==========================

The changes made for area after the revised plan (the energy counter ring, the DVFS sequencer
reading the limit controller's held targets, the DVFS tick timebase and commit hold, the recomputed
budgets and the per-cluster power store) were read independently of their writing, after their
RTL was written, with only the requirements and the specification. RV-15 was a gap in the
specification only, and the design already resets that state. The fixes of the other findings were
specified first and reviewed before their RTL (next section). The following table gives each
finding with the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RV-9
     - Cluster 2 at ratio 20 and code 100 raises its frequency to 24, which the old table allows at
       code 100. A commit that raises ratio 24's need to 110 lands at the next boundary while the
       PLL request is in flight, so the cluster runs at 24 on a rail the active table calls too low
       until the following voltage raise completes.
     - high
     - A frequency raise holds the table commit like a lower, and no frequency raise starts while a
       table commit is pending.
     - ``test_dvfs.OpTableCommitDuringRaise``, ``test_dvfs.test_commit_blocks_raise_start`` and
       ``test_dvfs.test_commit_during_raise`` (unit), ``dvfs:prove`` (raise invariant)
   * - RV-10
     - A voltage raise for ratio 40 completes while the hot cap has lowered the target to 24. The
       frequency goes to 24 as a raise, and no rule lowers the rail from 120 to the 90 that ratio 24
       needs while the cap holds.
     - medium
     - Rule 3 lowers the rail whenever the frequency is at its target and the rail is above its
       need. The lowered flag is gone.
     - ``test_dvfs.HotCapCutsRaise``, ``test_dvfs.test_cap_cuts_raise`` and
       ``test_dvfs.test_uncertain_settle`` (unit)
   * - RV-11
     - A commit changes a timeout setting while a request waits, so the request ends by the new
       setting and its bound is neither the old nor the new one.
     - medium
     - The bound is stated with the smallest and largest bounds in force since the wait started.
       The assertions and the proof track the largest bound across changes.
     - ``test_dvfs.TimeoutChangedMidRequest``, ``test_dvfs.test_timeout_change_mid_request``
       (unit), ``dvfs:prove``, ``dvfs:drain``
   * - RV-12
     - The limit controller's flop table says the DVFS sequencer copies the targets at the posting
       pulse, while the DVFS section says it reads them live at each visit.
     - medium
     - The limit section now says the ratios are read live.
     - None (wording)
   * - RV-13
     - One voltage lower in flight holds back every computation setting, so a limit written
       mid-epoch can wait for a whole request lifetime.
     - medium
     - The operating-point table is a bank of its own, and only its commit waits for the DVFS hold.
     - ``test_dvfs.SettingsCommitWithoutTable``, ``test_dvfs.MainCommitWhileTableHeld``,
       ``test_limit.LimitCommitWhileTableHeldTest``, ``test_regs.test_main_commit_while_held`` and
       ``test_regs.test_table_commit_held`` (unit)
   * - RV-14
     - Leaving manual mode resumes the law from the log frequency held before manual mode, unclamped
       by settings committed meanwhile, and DVFS can act on that target before the first clamped
       post.
     - medium
     - Manual mode keeps the log frequency clamped by the run's clamps and takes no step.
     - ``test_limit.LimitManualClampTest``, ``test_limit_ctrl.test_manual_clamped_by_new_maximum``
       (unit)
   * - RV-15
     - The telemetry reset list left out the counter ring position and the request and adder
       stages, which keep the ring aligned with the clusters.
     - low
     - The specification lists them. The design already resets them.
     - ``test_telemetry.TelemetryResetInTraffic``
   * - RV-16
     - The overrun paths are unreachable while the LNS unit answers within 8 cycles, but a late
       limit run would read the next epoch's powers for its remaining items, and a lost response
       would stop the limit stage for good.
     - low
     - A run still active in cycle 319 is aborted on the boundary edge and the next start is
       skipped, so late responses drain unused.
     - ``test_limit_ctrl.test_lost_responses``, ``test_limit_ctrl.test_late_responses``,
       ``test_limit_ctrl.test_overrun`` (unit)

Review of the commit and overrun fixes
======================================

The specification of the fixes for RV-9 to RV-16 was read independently of its writing, before
its RTL was written, with only the requirements and the specification. Every finding was fixed in
the specification and then in the RTL. The following table gives each finding with the test or
run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RV-17
     - Cluster 3 lowers its rail from 120 to 105 at ratio 24 under a held table commit that raises
       every need by 20. Two regulator timeouts fault it and release the hold, and a late done keeps
       the drain open past the boundary that commits the table. The safe ratio 16 now needs 110
       against a rail of 105, so rule 2 never lowers the frequency and the faulted cluster stays at
       24.
     - medium
     - A frequency lower and its retry need no check of the rail, because a lower only adds
       margin. The first ordering invariant covers raises only.
     - ``test_dvfs.test_fault_falls_after_commit``,
       ``test_dvfs.test_fault_lower_retry_after_commit`` (unit)
   * - RV-18
     - ``CTRL.COMMIT`` read 1 until the table commit, so firmware that waits for it before the next
       group waited up to about 93 epochs for a limit change.
     - medium
     - ``COMMIT`` shows the main commit only and the read-only bit ``CTRL.TABLE`` the table commit,
       with a wait rule for each bank.
     - ``test_regs.test_table_commit_held``, ``test_regs.test_op_point_waits_for_commit`` (unit)
   * - RV-19
     - A limit run whose last antilog result arrives in cycle 318 posts in cycle 319, and whether
       it has also overrun was not defined.
     - low
     - A run overruns when its posting pulse would come after cycle 319.
     - ``test_limit_ctrl.test_late_responses`` (unit)
   * - RV-20
     - The abort drops an LNS request that was never accepted, against the hold-until-ready rule of
       the port.
     - low
     - The withdrawal is the one stated exception, and the handshake assertion is exempt in the
       abort cycle only.
     - ``test_limit_ctrl.test_overrun`` (unit), assertion ``a_abort_withdraws``
   * - RV-21
     - A lost LNS response would still stop the power stage for good.
     - low
     - The power section states that the LNS unit has no drop path, which its latency assertions
       check, so the power stage needs no abort.
     - None (a lost response needs a fault of the LNS unit)
   * - RV-22
     - The DVFS and register flop inventories and the review table were not updated for the change.
     - low
     - Inventories updated (489 and 2,223 bits).
     - ``make synth-units``
   * - RV-23
     - The state table defined L too broadly, and "a new bound at or below its E" compared visits
       with ticks.
     - low
     - L is defined as a rule 3 lower or a rule 2 raise with its retry, and a changed bound is
       checked as E x 2^K >= B.
     - ``test_dvfs.test_timeout_change_mid_request`` (unit)

Review of the remaining area changes
====================================

Three area changes had not been read on their own: the computation settings shared by all
clusters, the activity accumulator's partial-sum ring and the flops that store a complement. They
were read independently of their writing, with only the requirements and the specification, after
their RTL was written. The fixes of RV-24 to RV-28 were specified first and read again
independently before their RTL (next section). The following table gives each finding with the
test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RV-24
     - Firmware adds 1 to every event shift and lowers ``ACT_EXPONENT`` by 1 in one commit, which
       must leave every power unchanged. The sums of cores 0 to 28 of the last window are converted
       with the old exponent before the boundary and those of cores 29 to 31 with the new one after
       it, so cluster 7 is published at 62.5% of its dynamic power for one epoch and the limit
       controller acts on it.
     - high
     - ``ACT_EXPONENT`` belongs to the activity window. A 6-bit window exponent loaded on every
       boundary edge serves the sums that arrive in cycles 0 to 2.
     - ``test_window_settings.WindowRecalibrationTest``, ``WindowExponentStepTest``,
       ``WindowExponentTwoCommitsTest``, ``test_power.PowerCommitTest``,
       ``test_power_seq.test_act_exponent_commit_on_boundary`` (unit), assertion
       ``a_late_sum_window_exponent``
   * - RV-25
     - With every cluster clamped (light load at ``LOG_F_MAX``, manual mode, or heavy load at
       ``LOG_F_MIN``) the unclamped weight sum is zero and item 50 divides the pool by it. The LNS
       unit flags an overflow, so ``LNS_STATUS.OVERFLOW`` and its interrupt are set in every run.
     - medium
     - Item 50 takes the zero word as its dividend when the weight sum is zero, and 0 / 0 is zero
       with no flag.
     - ``test_window_settings.ClampedLightLoadTest``, ``ClampedManualTest``,
       ``test_limit_ctrl.test_every_cluster_clamped`` (unit)
   * - RV-26
     - The telemetry text said that the counter adder always reads slot 0, but a response that
       meets a ring write must add to slot 1, and odd slots need an inversion on the adder and bus
       read paths.
     - low
     - The text states the slot select and the odd-slot inversion as built. The RTL was right.
     - ``test_telemetry.EnergyRingDifferentPowers``, ``EnergyRingReadSweep``,
       ``test_telemetry.test_energy_split_requests`` (unit)
   * - RV-27
     - The telemetry reset paragraph cleared a count of outstanding requests that the flop
       inventory does not hold.
     - low
     - Phrase removed. The count exists only for the simulation assertions.
     - ``make synth-units`` (1,644 flops)
   * - RV-28
     - The limit item table left the order of the pool and weight sums open. Read as four pool
       sums first, items 37 to 39 follow the terms they add by 9, 8 and 7 cycles, which fails for
       an LNS latency of 6 to 8.
     - low
     - The table gives the alternating order of the RTL, in which every result is used at least
       10 cycles after its request.
     - ``make bench-limit`` and ``make bench-epoch``, which check the request cycle of
       every item against the reference list

Review of the window exponent and zero dividend fixes
=====================================================

The specification of the fixes for RV-24 to RV-28 was read a second time independently of its
writing, before its RTL was written, with only the requirements and the specification. The
acceptance cycle of every limit item was recomputed, and the 10-cycle rule held at every LNS
latency from 1 to 8. Every finding was fixed in the specification and then in the RTL. The
following table gives each finding with the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RV-29
     - In manual mode with ``LEAK_A`` zero and the four cores of cluster 3 idle, ``P_3`` is the
       zero word and item 63 divides 12.5 W by it. The overflow flag and its interrupt are set in
       every run, although the frequency law ignores the quotient of a zero power.
     - medium
     - Items 60 to 67 take the zero word as their dividend when ``P_c`` is the zero word. A limit
       over a zero average (items 15 and 16) still sets the flag, because a zero die power shows a
       power model that is not programmed.
     - ``test_window_settings.ClampedManualIdleClusterTest``,
       ``test_limit_ctrl.test_zero_cluster_power`` (unit), assertion
       ``a_pool_and_step_divide_zero``
   * - RV-30
     - The LNS saturation rule exempted zero operands "except a zero divisor", which flags 0 / 0,
       while the fix of RV-25 relies on 0 / 0 setting no flag.
     - low
     - The rule reads "except a zero divisor with a non-zero dividend", as the unit is built.
     - ``test_lns_unit.test_directed`` (unit)
   * - RV-31
     - The power test table placed the log requests of cores 29 to 31 in cycles 0 to 2, which is
       when their sums arrive. The requests follow one cycle later.
     - low
     - Cycles 1 to 3.
     - Assertion ``a_late_sum_window_exponent``
   * - RV-32
     - The light-load test case left ``CURRENT_MAX`` at its reset value, so every cluster was
       current-limited and the upper clamp was never reached.
     - low
     - The case sets ``CURRENT_MAX`` to 100 A and reaches ``LOG_F_MAX`` through several runs.
     - ``test_window_settings.ClampedLightLoadTest``
   * - RV-33
     - The telemetry test table asked for the limit stage to hold the antilog converter between
       energy requests at the top level, which cannot happen because the limit stage uses it only
       from about cycle 153.
     - low
     - The case is a unit testbench case.
     - ``test_telemetry.test_energy_split_requests`` (unit)

Review of the RTL
=================

The RTL of every unit was read against its specification and the requirements, with cases worked
through the code step by step. The following table gives each finding with the test or run that
covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RV-34
     - Cluster 3 lowers its rail and the regulator done then sticks high. The drain wait expires
       and faults the cluster, so its target falls to ``SAFE_RATIO``, but every later visit finds
       the done high and starts a new drain wait before any rule. No PLL request is raised, so the
       cluster stays at its ratio and no cap that lowers its target takes effect.
     - high
     - A stuck cluster whose PLL acknowledge is low is ready while only its done is high, when its
       target is below its ratio, and then takes rule 2. No voltage request starts while the done
       is high.
     - ``test_review_cases.StuckDoneSafeFall``, ``make bench-dvfs`` (random misbehaviour and
       acknowledge-after-reset cases), ``make formal``
   * - RV-35
     - The first-visit flags of the activity accumulator's weighting pipeline had no reset. They
       took their values only because the reset synchronizer gives two edges in reset.
     - low
     - Both flags are reset to the first-visit value.
     - ``make bench-activity``, ``make top-seed5``
   * - RV-36
     - The fixed-priority arbiter in front of the LNS unit and the antilog converter holds no
       assertion of its own.
     - low
     - None. The arbiter has no state or clock, and the clients' hold assertions and the one-grant
       assertions of ``chb_top`` check its handshakes.
     - Assertions of ``chb_top``, ``chb_power_seq`` and ``chb_limit_seq``
   * - RV-37
     - The droop sequencer resets its per-stage counters to zero without the inversion of the
       stored stage, so alternate clusters hold 0 and 0xFFFF after reset.
     - cosmetic
     - None. The first visit of every cluster reloads the counter.
     - ``make bench-droop``

Review of the register-file storage
===================================

The move of the serially accessed arrays and settings into register files was first read in the
plan, where it broke in three places, and then in its specification, before the RTL, with only the
requirements and the specification. The following table gives each finding with the test or run
that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-22
     - Energy counters in a register file without reset. A low-word read in the first cycle after
       reset returns X, and the first update adds the cluster power to X, so the counter stays X.
     - high
     - A written flag per half-word in reset flops, and a half-word never written reads as 0.
       Every array states how a word not written since reset is read.
     - ``test_storage.EnergyFirstReadsAndUpdates`` (``make top-storage``),
       ``test_telemetry.test_energy_reads_from_reset`` (``make bench-telemetry``), and the X checks
       of ``make gate`` with the project's macro model
   * - DR-23
     - The unit guidance summed to 43,400 cells hierarchical, about 39,500 flat, against a cap of
       37,000, and per-core voltage domains add about 2,500 more.
     - high
     - The computation settings read one word at a time also move into two-slot register files,
       and the guidance is rebuilt to 39,250 hierarchical (about 35,800 flat) against a cap of
       36,500 for the release-1.0 features.
     - ``make synth`` and ``make synth-units`` (results in the README)
   * - DR-24
     - Empty droop log with both pointers at word 5. A pop reads word 5 in its setup phase while
       the aggregator's record is written to word 5, so the pop returns X and removes the entry,
       and the event gives neither an entry nor a drop.
     - high
     - The oldest entry sits in a head register, a record goes straight there when the head will
       be empty and the register file holds nothing, and the register file is never read at a word
       that is being written.
     - ``test_storage.LogPopMeetsRecord`` (``make top-storage``),
       ``test_telemetry.test_pop_meets_record`` and ``test_pop_refill_phases`` (``make
       bench-telemetry``), and the wrapper's ``a_no_read_during_write`` in every run
   * - RV-38
     - Energy counters in one 16 x 32 register file. A low-word read set up between the low-half
       and high-half writes of an update would return the new low half and load the old high half
       into the holding register, a value 2^32 units from the truth. The update needs the read port
       twice per counter while a low-word read needs both halves in its setup phase.
     - high
     - The low-word read takes the port in its setup phase, and the high half is fetched into the
       holding register afterwards, by the update's own high-half read or a free cycle, or in the
       setup phase of the high-word read, which then returns the fetched word. A step of the update
       waits at most one cycle, and counter ``n`` is updated by the edge that ends cycle ``4n + 5``.
     - ``test_telemetry.test_energy_read_in_update_cycles`` and ``test_energy_read_stream``
       (``make bench-telemetry``), ``test_storage.EnergyFirstReadsAndUpdates`` (``make
       top-storage``), ``make top-telemetry``
   * - RV-39
     - A settings write held back by a unit read across a boundary. The written flag set only when
       the file is written misses the commit, and a slot chosen when the file is written picks the
       wrong slot after the flip, so a stale value stays active.
     - medium
     - The slot of a write is fixed and its written flag set when the write is accepted. A write
       that meets a read of its word waits in a one-word buffer, and a read of the buffered word and
       slot returns the buffered value.
     - ``test_regs`` buffer tests of ``make bench-regs`` (cycles 318 and 319, with and without a
       pending commit, consecutive reads while a second write arrives),
       ``test_storage.LimitWritesMeetReads`` and ``PowerWritesMeetReads`` (``make top-storage``)
   * - RV-40
     - A register file read in the setup phase gives its data in the access phase, but the APB
       slave sampled read data at the end of the setup phase.
     - medium
     - A late read path in the slave puts register-file data on ``prdata`` in the access phase, with
       its select from flops loaded in the setup phase. The settings read file and telemetry's
       counter words use it.
     - ``make bench-regs``, ``make bench-telemetry``, ``make top-telemetry``, ``make top-storage``
   * - RV-41
     - The unit sections named no settings read port, and two weights that one item of the limit
       controller adds could not both be read in one cycle.
     - medium
     - The read ports are in the power and limit sections with the cycle of every read, the moved
       fields left the settings structures, and the first weight of a pair is held in a register.
     - ``make bench-power``, ``make bench-limit``, ``make bench-epoch``,
       ``test_storage.LimitSettingsFromFiles`` and ``PowerSettingsFromFiles``
   * - RV-42
     - The flop inventories of the register block, telemetry, activity and power sections still
       listed the moved arrays as flops.
     - medium
     - Every inventory lists the register files and the flops that remain.
     - ``make synth-units`` (README)
   * - RV-43
     - The partial-sum row read one visit ahead and wrote one visit behind, which does not match the
       two-stage activity pipeline.
     - low
     - A partial sum is read in the cycle after its core's visit and written two cycles later.
     - ``make bench-activity`` (every read and write checked against the model's schedule)
   * - RV-44
     - Reads of a settings file at a word number outside the file had no outcome.
     - low
     - The power model reads words 0 and 1 only and the limit controller words 0 to 15, and the
       register block asserts it.
     - Assertions of ``chb_regs_setfile`` in every run
   * - RV-45
     - With reset low from power-up, the activity accumulator's first-visit flag takes its reset
       value only at the first clock edge, which therefore read the partial-sum file at the word it
       wrote (simulator seed 29).
     - low
     - The read enable is also held off by ``rst_n``.
     - ``make bench-activity`` at seed 29 (fails before the fix), ``a_no_read_during_write``

Review of the per-core voltage domains
======================================

The per-core voltage domains were first read in the plan, where the power model broke in two
places, and then in the specification, before the RTL, with only the requirements and the
specification. The following table gives each finding with the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-20
     - Rail at 0.90 V, a dropout of 10 codes and cores at 0.85 V drawing 34 W. The rail carries
       40 A, but the cluster power divided by the rail voltage gives 37.8 A, so a 39 A limit never
       clamps, and the averages see 34 W while the die draws 36 W.
     - high
     - Each core's term is a current, the cluster sums the core and leakage currents, and the
       cluster power is that current times the rail voltage. The current test of the limit
       controller then compares the cluster current.
     - ``test_core_power.CoreRailPowerTest``, ``CoreClosedLoopStepTest`` and
       ``CoreCurrentLimitTest`` (``make top-core-power``), ``test_power_seq.test_cores_below_rail``
       (``make bench-power``)
   * - DR-21
     - Core code 200 with a voltage offset of 64. Twice the voltage log overflows Q5.10, so the
       core's power comes out 2^-32 of its value.
     - high
     - No voltage log is doubled. The current form uses the core voltage log once.
     - ``test_core_power.CoreHighestCodeTest``, ``test_power_seq.test_highest_code_and_offset``
   * - RV-46
     - Need 200 at the target ratio and a dropout committed from 55 to 63 during a core step. The
       rail is at 255, the cores at 200 are above the rail less the dropout, and the frequency
       raise took no account of the dropout.
     - high
     - A frequency raise also needs need + trim + dropout at or below the rail for every core,
       and so does its retry. Where firmware breaks the range rule, the rail may go to 255 and the
       cluster stays below its target.
     - ``test_dvfs.test_raise_under_dropout`` (``make bench-dvfs``), assertion
       ``a_freq_cores_under_rail``, the DVFS proof
   * - RV-47
     - A critical cap arrives during a raising core step. The next ready visit stepped the cores
       before it lowered the frequency, and only the order of other pending state decided which
       came first.
     - medium
     - A core step needs T not below R, so a lower always lowers the frequency first and the
       cores then step once.
     - ``test_dvfs.test_cap_during_core_step``
   * - RV-48
     - A dropout commit during a rail raise that times out. The retry raised the old code, below
       the highest core bound plus the new dropout.
     - medium
     - A retried rail request also needs at least the highest core bound plus the dropout, or it
       is dropped and rule 1 raises afresh. The same holds for a retried frequency raise.
     - ``test_dvfs.test_volt_retry_under_dropout``, ``test_freq_retry_under_dropout``, assertion
       ``a_rail_above_core``
   * - RV-49
     - Every core of a cluster at code 0 with a voltage offset of 0. The leakage division by a
       zero voltage saturated the cluster power and set the overflow flag.
     - medium
     - A zero divisor presents the zero word as the dividend, so an unpowered cluster draws no
       leakage current.
     - ``test_power_seq.test_unpowered_cluster``
   * - RV-50
     - The power sequencer had no input or boundary sample for the core codes, so a verifier could
       not tell which code a core current used or when it was taken.
     - low
     - The core codes come in on ``core_vcode_i``. They were first sampled on the boundary edge
       with the rail codes, and each is now read once per run in a stated cycle (RV-61). The
       present code of a core is its payload.
     - ``test_power_seq.test_highest_code_per_cluster``, ``test_core_power.CoreSampledCodesTest``
   * - RV-51
     - Rule numbers, the scope of the commit hold and the flop inventories did not match the new
       decision table, so a model built from them let a trim commit land during a core step.
     - low
     - The hold covers rail lowers, frequency raises and core steps in every section, and the
       inventories list the core state.
     - ``test_dvfs.test_trim_commit_held_by_step``, ``test_core_rails.TrimCommitHeldByCoreStep``,
       ``test_core_power.CoreStepHoldTest``, ``make synth-units``
   * - RV-52
     - Whether the largest code step of a core step was fixed at its start or taken afresh was not
       stated, and the two readings time out 17 ticks apart.
     - low
     - It is taken afresh at every tick visit over the cores still requesting.
     - ``test_core_rails.CoreDoneAtExpiryVisit``, ``test_dvfs.test_cores_complete_apart``
   * - RV-53
     - A core step whose last request fell by a timeout read as a completed step, which cleared
       the retry, so a dead core regulator never faulted its cluster.
     - low
     - A step completes only when its last request falls by a done, and a timeout follows the
       timeout rules.
     - ``test_dvfs.test_core_timeout_retry``, ``test_core_fault_safe_ratio``,
       ``test_core_rails.CoreTimeoutTwiceFaults``

Review of the limit law at the ends of the log range
====================================================

The fixes for a zero or negative current cap and for a budget ratio beyond the log range were
specified first and read independently of their writing, before their RTL was written, with only
the requirements and the specification. The draft made the direction of an out-of-range ratio
depend on the sign of ``GAIN_COEF``. The following table gives each finding with the test that
covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RV-54
     - ``GAIN_COEF`` 127 and ``GAIN_SHIFT`` 15 with ``log_f_c`` at 8192. A ratio of log -16384
       steps by -63, while a ratio one unit lower underflows and sends the cluster to ``lo_c``,
       where the law with the true error would step by -64. At gains below 1 the rule moves a
       cluster much further than the law would.
     - high
     - Kept. A budget more than 2^16 times below the power is treated as no budget, which is the
       safe direction for a power cap, and a budget 2^16 times above it is at least the largest
       upward step the gain could give. The rule is stated with an example of the difference.
     - ``test_limit_ctrl.test_ratio_beyond_range`` (``make bench-limit``),
       ``test_limit_law.RatioBeyondRange`` and ``RatioBeyondRangeOverflow`` (``make top-epoch``)
   * - RV-55
     - ``GAIN_COEF`` -1 with ``P_c`` 2 W. A budget of 2^-16 W underflowed the ratio and went to
       ``hi_c`` by the draft's sign rule, while a zero budget went to ``lo_c``. At ``GAIN_COEF`` 0
       the tiny budget held ``log_f_c`` and the zero budget did not.
     - low
     - An out-of-range ratio acts the same whatever the gain, so a tiny budget and a zero budget
       both go to ``lo_c``.
     - ``test_limit_ctrl.test_ratio_beyond_range`` at four gains,
       ``test_limit_law.RatioBeyondRangeIgnoresGain`` and ``RatioBeyondRangeOverflowIgnoresGain``
       at a zero and a negative gain (``make top-epoch``)
   * - RV-56
     - The light-load zero-divisor case gave no gain. At ``GAIN_COEF`` 127 and ``GAIN_SHIFT`` 0
       every step overflows, so ``LNS_STATUS.OVERFLOW`` sets against the expected 0.
     - low
     - The case gives ``GAIN_COEF`` 64 and ``GAIN_SHIFT`` 7, as its test uses.
     - ``test_window_settings.ClampedLightLoadTest`` (``make top-spec``)

Review of the DVFS look-ahead and the power run's reads
=======================================================

The DVFS visit was split so that cycle t - 1 forms the effective target, the table lookup and the
compares of the cluster visited in cycle t, and the power run was changed to read the rail codes,
core codes and temperatures in the cycles that use them instead of copying them at the boundary.
Both changes were specified first and read independently of their writing, before their RTL was
written, with only the requirements and the specification. The following table gives each finding
with the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RV-57
     - A PLL lower of cluster 0 ends in cycle 768 with ``DRAIN_TIME`` 32 and a table commit on edge
       1279. The draft held a drain wait that saw its acknowledge low at the visit after the
       commit, so the wait ended in cycle 1288, past its bound of 512 cycles, and a lock that rose
       again kept the old E and faulted the cluster as stuck at the next tick.
     - medium
     - The visit after a table commit ends a drain wait as any visit does. With a retry pending the
       wait restarts with E cleared and the retry is decided at the next visit.
     - ``test_dvfs_visit.StaleVisitEndsDrain``, ``StaleVisitRestartsRetryDrain`` and
       ``StaleVisitRestartedDrainHeld`` (``make top-spec``)
   * - RV-58
     - A ``DVFS_FAULT`` clear whose pulse lands in the cycle before the visit after a table commit.
       The draft's list of what that visit still handles left the clear out, so it could be read
       as applied, deferred or lost.
     - low
     - Fault clears apply at that visit as at any other.
     - ``test_dvfs_visit.StaleVisitAppliesFaultClear`` and ``test_spec_dvfs.FaultClearAtVisit``
       (``make top-spec``)
   * - RV-59
     - A commit of a lower timeout on edge 1279 while cluster 0 waits with E x 2^K between the new
       and the old bound. The timeout section said the new bound applies from the next tick visit,
       while the visit in cycle 1280 reads the settings of cycle 1279.
     - low
     - A changed timeout applies from the first tick visit whose cycle t - 1 follows the commit.
     - ``test_dvfs_visit.StaleTickVisitOldTimeout`` (``make top-spec``)
   * - RV-60
     - With one cluster the same cluster is visited in every cycle, so values formed in cycle
       t - 1 miss what the visit of cycle t - 1 writes.
     - low
     - ``CFG.num_clusters`` is at least 2, which the sequencer asserts.
     - Elaboration assertion of ``chb_dvfs_seq``
   * - RV-61
     - The flop inventories of the DVFS sequencer and the power sequencer did not list the
       look-ahead registers and still listed the boundary bank of 400 flops.
     - low
     - Both inventories were brought to the new state and checked against the hierarchical run.
     - ``make synth-units``
