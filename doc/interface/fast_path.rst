Fast path
---------

The fast path is made of three units. The margin aggregator (``chb_margin_agg``) compares the margin
code of every core with its cluster's thresholds and reports emergencies, debounced warnings and
droop events. The droop sequencer (``chb_droop_seq``) turns emergencies, warnings, thermal critical,
the external throttle and DVFS stuck faults into one throttle level per cluster, drives
``issue_throttle`` and ``clock_stretch`` from its own registers, and releases the level one step at
a time in the cluster's release slot. The thermal unit (``chb_thermal``) filters the eight sensors,
keeps the hot, critical and invalid states, and handles the external throttle pins.

Each unit uses its settings in the cycle in which they are present on ``cfg_i``, so a change takes
effect at once. Cycles are counted as in the timing base. A signal "in cycle k" is the value present
during cycle k, and a register loaded "on edge k" takes its new value on the rising edge that ends
cycle k, so the new value is seen in cycle k + 1.

Margin aggregator
~~~~~~~~~~~~~~~~~

The aggregator compares the 32 margin codes on ``code_i`` with their cluster's thresholds as they
enter the input register. A channel is in emergency when its code is less than or equal to its
cluster's ``EMERG_THRESHOLD`` and in warning when the code is less than or equal to the cluster's
``WARN_THRESHOLD``. The two comparisons are independent, so an emergency is not also a warning unless
its code meets both thresholds. A cluster has a raw warning when any of its four channels is in
warning and an emergency when any of them is in emergency. The input register loads on every edge
and holds, per cluster, the smallest of the four codes (the cluster minimum), the raw warning and the
emergency. A code and the thresholds present in cycle k therefore give the flags and the cluster
minimum of cycle k + 1, so a new threshold on ``cfg_i`` in cycle k is first seen in the flags of
cycle k + 1.

``emergency_o`` is the emergency flag of the input register. A code present on ``code_i`` in cycle k
gives ``emergency_o`` high in cycle k + 1, and the droop sequencer shows level 7 and clock stretch in
cycle k + 2. At the top level an emergency code on ``margin_code`` in cycle k gives
``issue_throttle`` code 7 on all four cores of the cluster and ``clock_stretch`` high in cycle k + 2.

Warnings are debounced per cluster by a down-counter. Let N be ``DEBOUNCE``, where 0 acts as 1. On
every edge the raw warning is compared with the debounced state ``warning_o``. If they are equal, the
count loads N - 1. If they differ and the count is 0, the debounced state takes the raw value and the
count loads N - 1. If they differ and the count is not 0, the count decrements. The debounced warning
therefore rises in the cycle after the N-th consecutive cycle of raw warning and falls in the cycle
after the N-th consecutive clean cycle, where N is the value present in the cycle before the run
starts. A change of ``DEBOUNCE`` during a run applies from the next run. A code on ``code_i`` in cycle
k that starts a run of raw warning reaches ``warning_o`` in cycle k + 1 + N at the earliest. The count
is 0 after reset, so a run that begins in the first cycle out of reset ends after one cycle.

Droop events
~~~~~~~~~~~~

A droop event of a cluster starts in the first cycle (the start cycle) in which the cluster has a
raw warning or an emergency and no event of the cluster is running. It continues while the cluster
has a raw warning, an emergency or a debounced warning. The first cycle with none of the three is
the end cycle, and it is not part of the event. The minimum code of an event is the smallest
cluster minimum in the input register over every cycle from the start cycle to the cycle before the
end cycle. The start time is bits 25:3 of ``timestamp_i`` in the start cycle, in units of
8 cycles. At the top level a code driven on ``margin_code`` in cycle k reaches the input register in
cycle k + 1, so an event started by it has start time (k + 1) >> 3, modulo 2^23.

``status_o.event_end[c]`` is high in the end cycle e only. ``status_o.last_event[c]`` shows the most
recent event of the cluster, running or ended, as its start time (bits 28:6) and its minimum code so
far (bits 5:0). Both fields load on the edge of the start cycle, the minimum follows the event until
its end, and the fields then hold until the next start. On edge e a record of the event becomes
pending. The record fields are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``cluster``
     - 31:29
     - Cluster of the event
   * - ``timestamp``
     - 28:6
     - Start time, ``timestamp`` bits 25:3 of the start cycle
   * - ``min_code``
     - 5:0
     - Minimum code of the event

Records leave through a one-entry output register on ``rec_valid_o``, ``rec_o`` and ``rec_ready_i``.
The register loads when it is empty or when its record is accepted in that cycle (``rec_valid_o``
and ``rec_ready_i`` both high), and it takes the pending record of the lowest-numbered cluster. A
record that becomes pending on edge e can therefore be offered from cycle e + 2. While
``rec_valid_o`` is high and ``rec_ready_i`` is low, ``rec_o`` does not change. A record in the output
register is never replaced. At the top level ``rec_ready_i`` is tied high, so one record leaves per
cycle, in cluster order among the pending records.

A pending record is read from ``last_event`` when it loads, and a new start overwrites
``last_event``. When a cluster starts a new event in cycle s while its record is pending and the
record is not loaded on edge s, the record is discarded on edge s and counted on ``rec_lost_o`` in
cycle s. ``rec_lost_o`` in cycle s is the number of clusters for which this holds, from 0 to 8. A
record that loads in its cluster's start cycle is not lost. Note that ``rec_lost_o`` depends on
``rec_ready_i`` in the same cycle. Every droop event that ends therefore gives exactly one record
accepted on ``rec_o`` (``rec_valid_o`` and ``rec_ready_i`` high) or one count on ``rec_lost_o``,
and never both. For example, when all eight clusters end an event in cycle e and start again in
cycle e + 4 with ``rec_ready_i`` high, the records of clusters 0 to 3 load on edges e + 1 to e + 4
and ``rec_lost_o`` is 4 in cycle e + 4.

The aggregator ports are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 22 8 50

   * - Port
     - Type
     - Dir
     - Description
   * - ``cfg_i``
     - ``chb_margin_cfg_t``
     - in
     - Thresholds per cluster and ``DEBOUNCE``
   * - ``code_i``
     - 32 x 6
     - in
     - Margin code per core
   * - ``timestamp_i``
     - 32
     - in
     - Cycle timestamp
   * - ``emergency_o``
     - 8
     - out
     - Emergency per cluster, from the input register
   * - ``warning_o``
     - 8
     - out
     - Debounced warning per cluster, registered
   * - ``rec_valid_o``
     - 1
     - out
     - Droop record valid, held until accepted
   * - ``rec_o``
     - ``chb_droop_rec_t``
     - out
     - Droop record
   * - ``rec_ready_i``
     - 1
     - in
     - Droop record accepted
   * - ``rec_lost_o``
     - 4
     - out
     - Number of pending records discarded in this cycle
   * - ``status_o``
     - ``chb_margin_status_t``
     - out
     - ``warning`` equals ``warning_o`` and ``emergency`` equals ``emergency_o``. ``event_end`` and
       ``last_event`` are described above.

Flop inventory
^^^^^^^^^^^^^^

The flops of the aggregator are listed in the following table. Start times are clocked through one
clock gate per cluster and the record register through one more.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - State held
     - Bits
     - Why
   * - Cluster minimum codes (8 x 6)
     - 48
     - Input register. The event minimum is taken from it.
   * - Raw warning and emergency (8 x 2)
     - 16
     - Input register. The flags are formed before it, so level 7 loads on the next edge.
   * - Debounced warnings (8)
     - 8
     - Drives ``warning_o``.
   * - Debounce counts (8 x 8)
     - 64
     - Every cluster counts its own run, up to a ``DEBOUNCE`` of 255.
   * - Event running (8)
     - 8
     - Tells a start from a running event.
   * - Event minimum codes (8 x 6)
     - 48
     - ``last_event`` and the record.
   * - Event start times (8 x 23), gated
     - 184
     - ``last_event`` and the record.
   * - Pending records (8)
     - 8
     - An ended event waits here for the output register.
   * - Record register and valid
     - 33
     - ``rec_o`` must hold while ``rec_ready_i`` is low.

The aggregator holds 417 flops (``make synth-units``). ``rec_lost_o`` is combinational and adds
none.


Droop sequencer
~~~~~~~~~~~~~~~

The sequencer keeps one throttle level from 0 to 7 per cluster. Its level registers drive
``throttle_o`` directly, and core ``n`` shows the level of cluster ``n / 4``. The request level R of
a cluster is the largest level requested in a cycle, or 0 when there is none. The level requests of
cluster c are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Input
     - Level requested
     - Source at the top level
   * - ``emergency_i[c]``
     - 7
     - Margin aggregator emergency
   * - ``warning_i[c]``
     - ``WARN_LEVEL``
     - Margin aggregator debounced warning
   * - ``critical_i[c]``
     - ``CRIT_LEVEL``
     - Thermal critical of sensor c, including the invalid latch
   * - ``ext_active_i``
     - ``EXT_LEVEL``
     - External throttle, for every cluster
   * - ``fault_i[c]``
     - 7
     - DVFS stuck acknowledge of cluster c

When R is above the level in cycle k, the level takes R on edge k, so a request input reaches
``throttle_o`` one cycle later. An emergency also sets ``stretch_o[c]`` on the same edge.

The level is released in visits. A visit of cluster c is a cycle with ``slot_start_i`` high and
``slot_index_i`` equal to c, so one cluster at most is visited in a cycle. Every cycle in which R is
at or above the level restarts the hold. Let H be ``HOLD`` and D be ``DWELL``, where a dwell of 0
acts as 1, and number the visits after the last restart 1, 2, 3 and so on (a visit in the restart
cycle itself is not counted). The level falls by exactly one on the edge of visit H + 1 and then on
the edges of visits H + 1 + D, H + 1 + 2D and so on, until it reaches 0 or the hold restarts.
``throttle_o`` therefore falls only in the cycle after a visit of its cluster. H is read at visit 1
and D at every step. At the top level the visits of one cluster are P = 8 x ``SLOT_LEN`` cycles
apart, so the first step comes H x P + 1 to (H + 1) x P cycles after the last restart cycle and
later steps come D x P cycles apart.

``stretch_o[c]`` rises on the edge of every cycle in which ``emergency_i[c]`` is high and falls on
the edge at which the level of the cluster falls from 7 to 6. When the emergency is the only request
at level 7, clock stretch is therefore held for the hold time after the emergency ends. Note that
another request at level 7 (a stuck fault, or a programmed level of 7) keeps clock stretch asserted
as long as it keeps the level at 7.

The sequencer ports are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 22 8 50

   * - Port
     - Type
     - Dir
     - Description
   * - ``cfg_i``
     - ``chb_droop_cfg_t``
     - in
     - Levels, ``HOLD`` and ``DWELL`` in visits (``SLOT_LEN`` is used by the top level)
   * - ``slot_index_i``
     - 3
     - in
     - Current release slot. It must step by one (modulo 8) at every slot start and be 0 in the
       first cycle out of reset, as the top-level slot counter is.
   * - ``slot_start_i``
     - 1
     - in
     - High in the first cycle of every slot
   * - ``emergency_i``, ``warning_i``, ``critical_i``, ``fault_i``
     - 8 each
     - in
     - Level requests per cluster
   * - ``ext_active_i``
     - 1
     - in
     - External throttle request
   * - ``throttle_o``
     - 32 x 3
     - out
     - Issue-throttle code per core
   * - ``stretch_o``
     - 8
     - out
     - Clock-stretch request per cluster
   * - ``status_o``
     - ``chb_droop_status_t``
     - out
     - Level and clock stretch of every cluster, equal to the outputs

Flop inventory
^^^^^^^^^^^^^^

The flops of the sequencer are listed in the following table. The counts are clocked through one
clock gate that opens at every slot start.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - State held
     - Bits
     - Why
   * - Throttle levels (8 x 3)
     - 24
     - Drive ``throttle_o`` directly.
   * - Clock stretch (8)
     - 8
     - Held through the hold time after an emergency.
   * - Restart flags (8)
     - 8
     - A restart loads the hold at the next visit, not when it happens.
   * - Hold and dwell counts (8 x 16), gated ring
     - 128
     - ``HOLD`` and ``DWELL`` count up to 65,535 visits.

The sequencer holds 168 flops (``make synth-units``).


Thermal unit
~~~~~~~~~~~~

One engine filters the sensors in turn. Sensor s is sampled (``code_i[s]`` and ``valid_i[s]``) in
every cycle k with k mod 8 equal to s, where k counts from 0 in the first cycle out of reset, so at
the top level in every cycle whose timestamp is s modulo 8. A sample is invalid when ``valid_i[s]``
is low or the code is 0 or 1023.

Each sensor holds a filter value y in units of 1/128 code, with 10 integer and 7 fraction bits. The
first valid sample of a sensor after reset loads y with the code (y = 128 x code). Every later valid
sample x moves y by a step toward 128 x. With F the value of ``FILTER_SHIFT`` and d = 128 x - y, the
step is ceil(d / 2^F) when d is positive and floor(d / 2^F) when d is zero or negative. An invalid
sample leaves y unchanged. The filtered temperature T is y rounded to a whole code with halves
rounded up, T = floor((y + 64) / 128).

Every nonzero step moves y by at least 1/128 code and never past 128 x. A steady valid input is
therefore reached exactly for every F from 0 to 7, whether it is approached from below or from
above, and T then equals the input code. A steady code at a set threshold therefore always sets
its state. After a step across the whole code range (from 1 to 1022, or back), y equals the new
input after 1, 17, 39, 78, 149, 281, 521 and 958 valid samples for F = 0 to 7.

Hot and critical are kept with hysteresis. After every sample of a sensor that has had a valid
sample, hot is set if T is at least ``HOT_SET``, cleared if T is at most ``HOT_CLEAR`` and otherwise
held. Critical works the same way with ``CRIT_SET`` and ``CRIT_CLEAR``. If a clear threshold is
programmed at or above its set threshold, a value that meets both sets the state. Because an invalid
sample leaves T unchanged, a sensor that goes invalid keeps its hot and critical states.

Every invalid sample increments the sensor's invalid count and every valid sample clears it. When an
invalid sample brings the count to ``INVALID_LIMIT`` or above (a limit of 0 acts as 1), the invalid
latch of the sensor is set and the count stops. The latch stays set until firmware clears it with
``sensor_clear_i[s]``. ``critical_o[s]`` is the critical state ORed with the invalid latch, so a
code that goes invalid at the critical threshold never releases critical.

A sample taken in cycle k updates the filter value, ``temperature_o[s]``, ``hot_o[s]``, the critical
state, the invalid count and the invalid latch on edge k + 1, with the settings present in cycle k + 1,
so the new values are seen in cycle k + 2. A change at ``code_i`` is therefore seen within 2 to 9 cycles. Before the first valid sample of
a sensor its temperature is 0 and hot and critical are low, while the invalid count and latch
already work.

A clear is applied at the next update of the sensor. When ``sensor_clear_i[s]`` is high in cycle j,
the latch and the count are cleared on the edge of the first update of sensor s in cycle j or later
(a cycle k >= j with k mod 8 equal to (s + 1) mod 8), and the sample of that update is not counted.
The latch is therefore seen low from cycle k + 1, which is 1 to 8 cycles after the clear, and it is
set again only after ``INVALID_LIMIT`` further invalid samples.

``ext_active_o`` is ``ext_in_i`` AND ``EXT_IN_ENABLE``, registered, so it follows ``ext_in_i`` one
cycle later. ``ext_out_o`` is the registered OR of the sources selected by ``EXT_OUT_SELECT`` and
follows them one cycle later. The sources are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 15 35 50

   * - Bit
     - Name
     - Source
   * - 0
     - ``EXT_OUT_CRIT``
     - Any bit of ``critical_o``
   * - 1
     - ``EXT_OUT_EMERG``
     - ``emergency_i`` (any cluster in emergency)
   * - 2
     - ``EXT_OUT_LIMIT``
     - ``limit_exceeded_i`` (any window over its limit)
   * - 3
     - ``EXT_OUT_FAULT``
     - ``dvfs_fault_i`` (any cluster faulted)

The status pulses ``hot_rise``, ``crit_rise`` and ``invalid_rise`` are high for one cycle, in the
first cycle in which some bit of ``hot_o``, ``critical_o`` or the invalid latches is high after
being low. ``status_o.temperature``, ``hot``, ``critical`` and ``ext_active`` equal the outputs of
the same names, and ``status_o.invalid`` holds the invalid latches.

The thermal ports are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 22 8 50

   * - Port
     - Type
     - Dir
     - Description
   * - ``cfg_i``
     - ``chb_thermal_cfg_t``
     - in
     - Filter shift, thresholds, invalid limit and external pin settings
   * - ``code_i``, ``valid_i``
     - 8 x 10, 8
     - in
     - Sensor codes with valid
   * - ``ext_in_i``
     - 1
     - in
     - External throttle input, already synchronized
   * - ``sensor_clear_i``
     - 8
     - in
     - Clear of the invalid latch per sensor
   * - ``emergency_i``, ``limit_exceeded_i``, ``dvfs_fault_i``
     - 1 each
     - in
     - Sources for ``ext_out_o``
   * - ``hot_o``, ``critical_o``
     - 8 each
     - out
     - Hot and critical per cluster (sensor s is cluster s)
   * - ``ext_active_o``
     - 1
     - out
     - External throttle active
   * - ``temperature_o``
     - 8 x 10
     - out
     - Filtered temperature per sensor
   * - ``ext_out_o``
     - 1
     - out
     - External throttle output
   * - ``status_o``
     - ``chb_thermal_status_t``
     - out
     - States and rise pulses

Flop inventory
^^^^^^^^^^^^^^

The flops of the thermal unit are listed in the following table. Every sensor bank is clocked
through its own clock gate and the ring through one more, which opens at every update.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - State held
     - Bits
     - Why
   * - Scan index
     - 3
     - Sensor sampled in this cycle.
   * - Sample register (code, valid, first-cycle flag)
     - 12
     - Separates the sensor ports from the filter adder.
   * - Filter integer bits (8 x 10), gated
     - 80
     - ``temperature_o``, and the integer part of y.
   * - Hot, critical and invalid latches (8 x 3), gated
     - 24
     - ``hot_o``, ``critical_o`` and the invalid latches.
   * - Filter fraction bits (8 x 7), gated ring
     - 56
     - At the largest ``FILTER_SHIFT`` a one-code difference still gives a whole step.
   * - Invalid counts (8 x 8), gated ring
     - 64
     - ``INVALID_LIMIT`` goes up to 255.
   * - Pending clears (8)
     - 8
     - A clear waits for the next update of its sensor.
   * - Rise pulses (3)
     - 3
     - Status events for the register block.
   * - External pin registers (2)
     - 2
     - ``ext_active_o`` and ``ext_out_o``.

The thermal unit holds 252 flops (``make synth-units``).


Reset state
~~~~~~~~~~~

The state of the fast path after reset is listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - State
     - Value after reset
   * - Margin input register
     - Every cluster minimum 63, raw warnings and emergencies low
   * - Debounced warnings, debounce counts, droop events, pending records
     - Low or 0
   * - ``last_event``, ``event_end``, ``rec_valid_o``, ``rec_lost_o``
     - 0
   * - Throttle levels, ``stretch_o``
     - 0
   * - Hold counts
     - Restart pending for every cluster
   * - Filter values, temperatures, hot, critical, invalid counts and latches
     - 0, and no sensor has had a valid sample
   * - Pending invalid clears
     - None
   * - ``ext_active_o``, ``ext_out_o``, rise pulses
     - 0
   * - Sensor sampled in the first cycle
     - Sensor 0
