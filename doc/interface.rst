=====================================
Chambal-PCU Interface Specification
=====================================

.. sectnum::
   :depth: 3

Design
======

Chambal-PCU is the droop response and power-capping controller of a 32-core server CPU die built as
eight clusters of four cores. It sits in the always-on power-management island and runs on one
320 MHz clock (``clk``, 3.125 ns) with one active-low asynchronous reset (``rst_n``).

The block has two paths. The fast path compares the margin code of every core against its cluster's
thresholds each cycle. An emergency forces clock stretch and issue-throttle code 7 without waiting
for a release slot, and the droop response sequencer then owns every release, one step at a time and
one cluster per release slot. The epoch path runs once per epoch of 320 cycles (1 us). Event counts
are weighted into per-core activities, the power model turns them into cluster and die power, and
the limit controller compares the power against two running-average limits and a current limit
and moves each cluster's frequency target. The DVFS sequencer carries the targets to the cluster
voltage regulators and PLLs in a safe order. Telemetry adds each cluster's power to its energy
counter every epoch and keeps a log of droop events for firmware.

All power arithmetic uses one 16-bit logarithmic number format (a sign and a Q5.10 log), held with a
zero flag as a 17-bit word, and one shared pipelined LNS arithmetic unit. The power model and the
limit controller are two stages of a software pipeline that share this unit.

The following figure shows the units and their main connections.

::

   margin codes --> [margin aggregator] --emergency, warning--> [droop sequencer] --> issue throttle,
                                                                  ^    ^               clock stretch
   thermal codes --> [thermal and external throttle] --critical, ext, stuck fault
   ext throttle in -->    | hot, critical, ext, temperature
                          v
   event incs --> [activity accumulator] --> [log conv] --> [power sequencer] <--> [LNS unit]
                                                                 | powers              ^
                                                                 v                     |
   droop records --> [telemetry] <---- [antilog conv] <--> [limit controller] ---------+
                          ^                                      | targets
                          v                                      v
   APB4 <--> [register block]                             [DVFS sequencer] --> voltage and PLL requests

Ports
=====

All ports are synchronous to ``clk`` except ``rst_n``, ``ext_throttle_in``, ``freq_lock``,
``volt_done`` and ``core_vdone``. Per-core and per-cluster ports are packed arrays. Core ``n`` belongs to cluster
``n / 4`` and thermal sensor ``s`` to cluster ``s``. The ports are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 14 8 56

   * - Port
     - Width
     - Dir
     - Description
   * - ``clk``
     - 1
     - in
     - 320 MHz clock
   * - ``rst_n``
     - 1
     - in
     - Active-low reset, asserted asynchronously, released through a two-flop reset synchronizer
   * - ``paddr``
     - 12
     - in
     - APB4 address (byte address, word aligned)
   * - ``psel``, ``penable``, ``pwrite``
     - 1 each
     - in
     - APB4 control
   * - ``pwdata``
     - 32
     - in
     - APB4 write data
   * - ``pstrb``
     - 4
     - in
     - APB4 write strobes
   * - ``pprot``
     - 3
     - in
     - APB4 protection type (ignored)
   * - ``pready``
     - 1
     - out
     - APB4 ready
   * - ``prdata``
     - 32
     - out
     - APB4 read data
   * - ``pslverr``
     - 1
     - out
     - APB4 slave error
   * - ``margin_code``
     - 32 x 6
     - in
     - Timing-margin code per core, already synchronized. A lower code means less margin.
   * - ``event_inc``
     - 32 x 8 x 3
     - in
     - Eight event-increment fields per core, already synchronized. Field ``[n][e]`` is the number of
       events of type ``e`` on core ``n`` in this cycle (0 to 7).
   * - ``issue_throttle``
     - 32 x 3
     - out
     - Issue-throttle code per core. Code 0 is full issue rate and code 7 is one eighth.
   * - ``clock_stretch``
     - 8
     - out
     - Clock-stretch request per cluster
   * - ``freq_ratio``
     - 8 x 8
     - out
     - Frequency ratio per cluster, stable while ``freq_req`` is high
   * - ``freq_req``
     - 8
     - out
     - PLL request per cluster (four-phase handshake)
   * - ``freq_lock``
     - 8
     - in
     - PLL lock acknowledge per cluster, asynchronous
   * - ``volt_target``
     - 8 x 8
     - out
     - Voltage target code per cluster, stable while ``volt_req`` is high
   * - ``volt_slew``
     - 8 x 3
     - out
     - Voltage slew setting per cluster, stable while ``volt_req`` is high
   * - ``volt_req``
     - 8
     - out
     - Voltage request per cluster (four-phase handshake)
   * - ``volt_done``
     - 8
     - in
     - Regulator done acknowledge per cluster, asynchronous
   * - ``core_vtarget``
     - 32 x 8
     - out
     - Voltage target code per core regulator, stable while ``core_vreq`` is high
   * - ``core_vreq``
     - 32
     - out
     - Voltage request per core regulator (four-phase handshake)
   * - ``core_vdone``
     - 32
     - in
     - Core regulator done acknowledge per core, asynchronous
   * - ``thermal_code``
     - 8 x 10
     - in
     - Thermal sensor code, synchronous to ``clk``
   * - ``thermal_valid``
     - 8
     - in
     - Thermal code valid
   * - ``ext_throttle_in``
     - 1
     - in
     - External throttle request, asynchronous
   * - ``ext_throttle_out``
     - 1
     - out
     - External throttle output
   * - ``irq``
     - 1
     - out
     - Interrupt, active-high level

Asynchronous inputs
-------------------

``ext_throttle_in`` and every ``freq_lock``, ``volt_done`` and ``core_vdone`` bit pass through their own
two-flop synchronizer, so the logic behind them sees a change two or three cycles after it occurs
at the port. A level of ``ext_throttle_in`` held for two periods of ``clk`` or longer is always seen,
and a shorter one can be missed. The platform must drive each acknowledge glitch-free and hold it
high until the request falls. The synchronizer delay is part of every latency given below for these inputs.

Regulator and PLL handshake
---------------------------

Each cluster has one voltage rail and one PLL, and each core has its own linear regulator fed from
its cluster's rail, so a core can run below the rail. Every rail, core rail and PLL has a four-phase
handshake. The request rises with a stable payload, the acknowledge rises when the target is
reached, the request falls, and the acknowledge falls. The payload never changes while the request
is high. A new request is raised only while the synchronized acknowledge is low, so a late
acknowledge can never complete the wrong request. The platform holds every cluster regulator and
PLL at the boot point (ratio 16, voltage code 64) and every core regulator at the boot core code
(``CFG.boot_core_vcode``, 64) while the block is in reset. The boot core code must be at most the
boot rail code less the reset dropout.

Clock, reset and timing base
============================

Reset
-----

``rst_n`` asserts asynchronously, and every flop that has a reset takes its reset value at once. The
release is synchronized by two flops, so the first cycle out of reset begins at the second rising
edge of ``clk`` after ``rst_n`` rises. The block has one clock domain, so a reset of the block is a
reset of every unit together. All requests to regulators and PLLs are low in reset, all
issue-throttle codes are 0 and clock stretch is low.

Epoch counter and timestamp
---------------------------

The epoch counter counts cycles 0 to 319 and wraps, starting at 0 in the first cycle out of reset.
Cycle 319 is the last cycle of an epoch, and the rising edge that ends it is called the boundary.
Everything this specification describes as happening at the boundary takes place on that edge.
The timestamp is a 32-bit cycle counter that is 0 in the first cycle out of reset and wraps.

Release slots
-------------

The droop sequencer releases in eight rotating slots, one per cluster. A slot lasts ``SLOT_LEN``
cycles (a length of 0 acts as 1). Slot 0 starts in the first cycle out of reset, and slot ``c + 1``
(modulo 8) starts in the cycle after slot ``c`` ends. A slot ends in the cycle in which its cycle
count reaches the ``SLOT_LEN`` present in that cycle, so a new length at or below the cycles already
spent ends the current slot in the first cycle in which the new length is present. Cluster ``c`` may
take a release step only in the first cycle of slot ``c``.

Data formats
============

LNS word
--------

Power and every other quantity of the power arithmetic is held as one 17-bit LNS word, the 16-bit
format with a zero flag. The fields are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 15 10 75

   * - Field
     - Bits
     - Meaning
   * - ``zero``
     - 16
     - The value is exactly zero, and the other fields are ignored
   * - ``sign``
     - 15
     - 1 for a negative value
   * - ``log_mag``
     - 14:0
     - Two's-complement log2 of the magnitude, 5 integer and 10 fraction bits (Q5.10),
       from -16 to 16 - 2^-10

The value of a word is 0 when ``zero`` is set and (-1)^sign x 2^(log_mag / 1024) otherwise, and the
log of a word means its ``log_mag`` field. Powers are in watts. The ulp of the format is 2^-10 in
the log domain. The running averages of the limit controller carry 6 more fraction bits (Q5.16).

Epoch pipeline
==============

The epoch path is a software pipeline with three stages. The activity window of epoch ``n`` closes
during epoch ``n``, the power model of that window runs in epoch ``n + 1`` and publishes its results
at the boundary that ends epoch ``n + 1``, and the limit controller runs on those results in epoch
``n + 2``. Frequency targets reach the DVFS sequencer when the limit stage ends, so the activity of
window ``n`` reaches the frequency targets in epoch ``n + 2``.

Settings change only at a boundary, and every stage reads the active settings of one epoch for all
of its work on a window. The settings of each stage and the epoch whose values it uses for window
``n`` are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Stage
     - Epoch
     - Settings
   * - Activity window
     - ``n``
     - ``ACT_MANTISSA``, ``ACT_SHIFT``, ``ACT_EXPONENT``
   * - Power model
     - ``n + 1``
     - ``VOLT_EXPONENT``, ``VOLT_OFFSET``, ``POWER_LEAK``, ``POWER_LOG_C``, ``POWER_LEAK_A``
   * - Limit controller
     - ``n + 2``
     - ``LIMIT_CTRL``, ``LIMIT_SHORT``, ``LIMIT_LONG``, ``ALPHA_SHORT``, ``ALPHA_LONG``,
       ``KEEP_SHORT``, ``KEEP_LONG``, ``CURRENT_MAX``, ``LIMIT_GAIN``, ``LOG_F_MIN``,
       ``LOG_F_MAX``, ``LOG_F_HOT``, ``LOG_F_EXT``, ``LOG_F_SAFE``, ``WEIGHTn`` and
       ``MANUAL_ENABLE`` (sampled in cycle 0)

``ACT_EXPONENT`` is applied by the power sequencer but read with the event weights, in the epoch in
which the window closes. The sums of cores 29 to 31 arrive at the power sequencer in cycles 0 to 2
of epoch ``n + 1`` and are converted with a copy of ``ACT_EXPONENT`` taken on the boundary, so a
commit on that boundary cannot split one window between two exponents (see conversions in the
power sequencer).

A stage still running at the boundary that should end it has overrun, and the run of that stage due
to start at the boundary is skipped. The overrun rules of each stage are given in its section.

Shared resources
================

The two computation stages share the LNS unit, and the limit stage shares the antilog converter with
telemetry. The outcome when both clients request a resource in one cycle is given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Resource
     - Outcome
   * - LNS unit, power and limit stages
     - Fixed priority. A power-stage request is always accepted. A limit-stage request is accepted
       only in a cycle without a power-stage request and waits otherwise.
   * - Antilog converter, limit stage and telemetry
     - Fixed priority, the limit stage first. A telemetry request waits while the limit stage
       has a request.

An APB write that meets a hardware update of the same register, or a boundary, has the outcome
given under collisions and settings commit in the register block.

Units
=====

The units are specified in turn below, in the order of the data flow, after the register block
through which firmware reaches all of them.

.. include:: interface/registers.rst
.. include:: interface/fast_path.rst
.. include:: interface/activity.rst
.. include:: interface/converters.rst
.. include:: interface/lns.rst
.. include:: interface/power.rst
.. include:: interface/limit.rst
.. include:: interface/dvfs.rst
.. include:: interface/telemetry.rst
.. include:: interface/storage.rst
