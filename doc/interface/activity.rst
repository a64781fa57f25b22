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
so window 0 of core ``c`` contains the increments of epoch cycles 0 to ``287 + c`` of epoch 0 only. ``sum_valid_o`` stays low until epoch cycle 291 of
epoch 0.

Counter range
~~~~~~~~~~~~~

A counter sees at most 32 increments of at most 7 between two visits, which is 224, so the 8-bit
counters never wrap. The largest weighted term of one visit is 8 x 224 x 15 x 2^7 = 3,440,640, and
a window can reach 34,406,400 before saturation. All 32 cores saturating in one epoch is legal and
gives 32 sums of 16,777,215.

Flops
~~~~~

The partial sums circulate in a ring of 32 entries that moves one place every cycle, so the entry
of the core in the update stage is always at its head and no clock gate, select or write decode is
needed. Counters and data flops carry no reset. The flops of the unit are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Group
     - Flops
     - Clock
   * - Event counters, 256 x 8
     - 2,048
     - ``clk``
   * - Partial sums, 32 x 24
     - 768
     - ``clk``
   * - Weighting pipeline
     - 159
     - ``clk``
   * - Output registers
     - 30
     - ``clk``
