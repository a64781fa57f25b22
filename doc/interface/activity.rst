Activity accumulator
--------------------

The activity accumulator (``chb_activity_acc``) turns the event increments of every core into one
weighted activity per core and epoch. It holds one 8-bit counter per core and event (256
counters) in flops and a 24-bit partial sum per core in a register file. A single weighting engine
visits one core per cycle, reads and clears that core's eight counters, weights the counts and adds
them into the core's partial sum. The visit that ends a core's window sends the saturated sum to the
power sequencer, and the next visit of that core starts a new partial sum from zero.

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

Partial-sum storage
~~~~~~~~~~~~~~~~~~~

The 32 partial sums are held in one register file behind ``chb_ram_1r1w`` (32 words of 24 bits,
word ``c`` for core ``c``). A visit passes through four stages, one cycle each, and the register
file is read one stage ahead of the update and written one stage after it. The stages of the visit
in epoch cycle ``t`` are listed in the following table.

======= ========= ================================================= =============================
Cycle   Stage     Work                                              Register file
======= ========= ================================================= =============================
t       0         Read and clear the counters, count x mantissa     None
t + 1   1         Shift and sum of the eight terms                  Read word ``c``
t + 2   2         Add the word read to the weighted sum, saturate   None
t + 3   3         Output register drives ``sum_o``                  Write word ``c`` from ``sum_o``
======= ========= ================================================= =============================

The output register is also the write-back register. Every visit writes its saturated partial sum,
so the word of a core holds the sum after its latest visit, and after the closing visit it holds the
closed sum until the next visit overwrites it. The word written in cycle ``t + 3`` is read again for
the next visit of the core in cycle ``t + 33``, so no bypass is needed. The write port is enabled
in every cycle with the full write mask.

Register file schedule
~~~~~~~~~~~~~~~~~~~~~~

Because the epoch is ten rounds of 32 cycles, the core visited in stage 0 is the epoch cycle modulo
32 in every cycle, also across the boundary, where 319 is followed by 0 (core 31 by core 0). In
cycle ``u`` the read port therefore addresses core ``(u - 1) mod 32`` and the write port core
``(u - 3) mod 32``. The two addresses differ by 2 modulo 32 in every cycle, so a word is never read
in the cycle in which it is written. The following table shows the accesses around a boundary and
in the first round of the next epoch, with the core of every stage.

=========== ============ ============================ ============================ =================
Epoch cycle Stage 0      Stage 1 read                 Stage 2 update               Stage 3 write
=========== ============ ============================ ============================ =================
287         31           30                           29                           28
288         0, closes    31                           30                           29
289         1, closes    0                            31                           30
319         31, closes   30                           29                           28, ``sum_o``
0           0, first     31                           30                           29, ``sum_o``
1           1, first     None, core 0 is first        31                           30, ``sum_o``
2           2, first     None                         0 from zero                  31, ``sum_o``
3           3, first     None                         1 from zero                  0
32          0            None, core 31 is first       30 from zero                 29
33          1            0                            31 from zero                 30
34          2            1                            0                            31
=========== ============ ============================ ============================ =================

Words not written since reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register file has no reset, and a word that has not been written since reset must never be
used. The first visit of a window (epoch cycles 0 to 31) does not read the register file. Its read
enable is low in stage 1 (epoch cycles 1 to 32), and stage 2 adds zero in place of the read data,
which is undefined in the cycle after a cycle without a read. The first-visit flags of stages 1 and
2 are set by reset, so the register file is not read during reset either.

The unit relies on ``epoch_cycle_i`` being 0 in the first cycle after reset, which the epoch timer
of the top level gives because it shares the reset. The first visit of core ``c`` after reset is
then in cycle ``c`` and writes word ``c`` in cycle ``c + 3``, and the first read of word ``c`` is in
cycle ``c + 33``. Every word is therefore written before it is first read. The write port also
writes during reset and in cycles 0 to 2 after it, with whatever the stages hold. Apart from the
first edge of reset, these writes go to words 30 and 31, because the epoch cycle is held at 0. The
first visits of cores 30 and 31 overwrite them in cycles 33 and 34, before their first reads in
cycles 63 and 64.

Reset
~~~~~

Reset clears the output valid and the pipeline flags. Increments presented during reset are
discarded, so window 0 of core ``c`` contains the increments of epoch cycles 0 to ``287 + c`` of
epoch 0 only. ``sum_valid_o`` stays low until epoch cycle 291 of epoch 0. A reset in the middle of a
window discards the partial sums, because the first window after reset does not read them.

Counter range
~~~~~~~~~~~~~

A counter sees at most 32 increments of at most 7 between two visits, which is 224, so the 8-bit
counters never wrap. The largest weighted term of one visit is 8 x 224 x 15 x 2^7 = 3,440,640, and
a window can reach 34,406,400 before saturation. All 32 cores saturating in one epoch is legal and
gives 32 sums of 16,777,215.

Flop inventory
~~~~~~~~~~~~~~

The core of each stage follows from the epoch cycle because an epoch is a whole number of 32-cycle
rounds, and only the output register holds it, where it also serves as the write address. The
closing flag is set only for the visit of a present core, and the stages carry no separate valid.
Counters and data flops carry no reset. A single flop clears every counter in the first cycle after
reset instead.

The full adders of the counters, of the weighting sums and of the partial-sum update are ASAP7
cells placed by hand, because the flow's mapper builds each of them from three or four gates and
the unit written with plain adders costs 2,185 more cells in ``make synth``. Bits 3 to 7 of a
counter, an increment by the carry out of bit 2, are also full adder cells with one operand tied,
one cell and one gate per bit, which took ``make synth`` from 40,837 to 39,774 cells. A cleared
visit leaves that carry low, so only the sum bits take the clear. Bits 1, 4 and 6 of every counter
are stored inverted, which lets each full adder take its operands without an inverter.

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
     - The first visit of a window neither reads the register file nor adds its data
   * - Closing-visit flags, 2 stages
     - 2
     - Mark the visit that closes a window, for ``sum_valid_o``
   * - ``sum_o``
     - 24
     - Saturated partial sum of the update, output and write data of the register file
   * - ``sum_valid_o`` and ``sum_core_o``
     - 6
     - Output register, loaded every cycle. ``sum_core_o`` is the write address.
   * - Partial sums, 32 x 24
     - 768
     - Register file, no flops. Sum of each core's open window, from one visit to the next.

The unit holds 2,225 flops and the register file. No flop of the unit holds a partial sum that
shifts from cycle to cycle, and the register file takes one read and one write per cycle.
