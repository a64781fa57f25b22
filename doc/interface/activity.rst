Activity accumulator
--------------------

The activity accumulator (``chb_activity_acc``) turns the event increments of every core into one
weighted activity per core and epoch. It holds one 8-bit counter per core and event (256
counters) and a 24-bit partial sum per core. A single weighting engine visits one core per cycle,
reads and clears that core's eight counters, weights the counts and adds them into the core's
partial sum. The visit that ends a core's window sends the saturated sum to the power sequencer
and restarts the partial sum from zero.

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
   * - ``clk``
     - 1
     - in
     - Clock
   * - ``rst_n``
     - 1
     - in
     - Synchronized active-low reset
   * - ``cfg_i``
     - ``chb_act_cfg_t``
     - in
     - Active event weights. They change only on a boundary edge.
   * - ``epoch_cycle_i``
     - 9
     - in
     - Epoch cycle, 0 to 319
   * - ``event_inc_i``
     - 32 x 8 x 3
     - in
     - Event increments, field ``[c][e]`` for core ``c`` and event ``e``
   * - ``sum_valid_o``
     - 1
     - out
     - High for one cycle per closed window
   * - ``sum_core_o``
     - 5
     - out
     - Core of the closed window
   * - ``sum_o``
     - 24
     - out
     - Weighted activity of the closed window, unsigned

Weights
~~~~~~~

Each event ``e`` has a weight ``W[e] = mantissa[e] x 2^shift[e]`` taken from the active settings,
with a 4-bit unsigned mantissa (0 to 15) and a 3-bit shift (0 to 7). The weight is applied by shift
and add, and a zero mantissa removes the event from the sum.

Visits and windows
~~~~~~~~~~~~~~~~~~

In the cycle with epoch cycle ``t`` the engine visits core ``c = t mod 32``, so every core is visited
ten times per epoch, at epoch cycles ``c``, ``32 + c``, ... ``288 + c``. A visit in cycle ``t`` reads
the increments that core ``c`` presented in the 32 cycles ``t - 32`` to ``t - 1``. The increment
presented in the visit cycle itself is counted by the next visit. Every increment is therefore
counted exactly once.

The visit at epoch cycle ``288 + c`` of epoch ``n`` closes window ``n`` of core ``c``. Window ``n``
contains the increments of core ``c`` presented from epoch cycle ``288 + c`` of epoch ``n - 1`` up to
and including epoch cycle ``287 + c`` of epoch ``n`` (320 cycles). All ten visits of a window fall in
epoch ``n`` and use the active weights of epoch ``n``. The closed sum is

``S[n][c] = min(2^24 - 1, sum over e of W[e] x N[e])``

where ``N[e]`` is the sum of ``event_inc[c][e]`` over the cycles of the window. The partial sum
saturates at every visit, which gives the same result because every term is non-negative.

Output timing
~~~~~~~~~~~~~

``sum_valid_o`` is high for one cycle, 3 cycles after the closing visit, with ``sum_core_o = c`` and
``sum_o = S[n][c]``. Core ``c`` of window ``n`` therefore appears in epoch cycle ``291 + c`` of epoch
``n`` for cores 0 to 28 and in epoch cycles 0, 1 and 2 of epoch ``n + 1`` for cores 29, 30 and 31.
Exactly 32 sums are sent per epoch, one per core in core order, and ``sum_valid_o`` is low in every
other cycle. The outputs are not held after the valid cycle.

Reset
~~~~~

Reset clears the output valid and the pipeline. Increments presented during reset are discarded,
so window 0 of core ``c`` contains the increments of epoch cycles 0 to ``287 + c`` of epoch 0
only. ``sum_valid_o`` stays low until epoch cycle 291 of epoch 0.

Counter range
~~~~~~~~~~~~~

A counter sees at most 32 increments of at most 7 between two visits, which is 224, so the 8-bit
counters never wrap. The largest weighted term of one visit is 8 x 224 x 15 x 2^7 = 3,440,640, and
a window can reach 34,406,400 before saturation. All 32 cores saturating in one epoch is legal and
gives 32 sums of 16,777,215.

Flop inventory
~~~~~~~~~~~~~~

The partial sums circulate in a ring of 32 entries that moves one place every cycle. The entry of
the core in the update stage is always at its head, and no clock gate, select or write decode is
needed. The sum written by a closing visit is at the tail of the ring in the next cycle, and the
tail drives ``sum_o``. The core of each stage follows from the epoch cycle because an epoch is a
whole number of 32-cycle rounds, and only the output register holds it. The closing flag is set
only for the visit of a present core, and the stages carry no separate valid. Counters and data
flops carry no reset. A single flop clears every counter in the first cycle after reset instead.

The full adders of the counters and of the weighting sums are ASAP7 cells placed by hand, because
the flow's mapper builds each of them from three or four gates and the unit written with plain
adders costs 2,185 more cells in ``make synth``. Bit 1 of every counter is stored inverted, which
lets both of its full adders take their operands without an inverter and saves 440 cells in
``make synth``.

The state held by the unit is listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - State held
     - Bits
     - Why
   * - Event counters, 256 x 8
     - 2,048
     - Increments of each core and event since its last visit
   * - Partial sums, 32 x 24
     - 768
     - Saturated sum of each core's open window, carried from one visit to the next
   * - Counter clear after reset
     - 1
     - The counters hold no reset value
   * - Products, 8 x 12
     - 96
     - Count x mantissa of every event, from the visit to the shift stage
   * - Shifts, 8 x 3
     - 24
     - The shift stage of the visit in epoch cycle 319 falls in the next epoch
   * - Weighted sum of the visit
     - 22
     - Sum over the events of count x weight, from the shift stage to the update
   * - First-visit flags, 2 stages
     - 2
     - The first visit of a window ignores the partial sum at the head of the ring
   * - Closing-visit flags, 2 stages
     - 2
     - Mark the visit that closes a window, for ``sum_valid_o``
   * - ``sum_valid_o`` and ``sum_core_o``
     - 6
     - Output register, loaded every cycle

The unit holds 2,969 flops (``make synth-units``).
