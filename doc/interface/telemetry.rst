Telemetry
---------

The telemetry unit (``chb_telemetry``) keeps a 64-bit energy counter per cluster, a droop log of
the last 32 droop events that firmware has not read, and two interrupt sources. It takes the
published cluster powers of the power model, the droop records of the margin aggregator and its
own register range of the register bus. Its registers are reached at offsets 0xC00 to 0xCFF.

Energy counters
~~~~~~~~~~~~~~~

Counter ``n`` holds the energy of cluster ``n`` in units of 2^-16 W x 1 us. Once per epoch it is
advanced by the cluster's published power (``CLUSTER_POWERn``) converted to fixed point by the
antilog converter, which is the power in watts with 16 fraction bits and, because an epoch lasts
1 us, also the energy of the epoch in counter units. The zero word adds 0, and a negative word,
which only a misprogrammed power model can give, adds its magnitude. One epoch adds less than
2^32. The counters wrap
modulo 2^64 and are cleared only by reset. One adder serves all eight counters.

The powers published at the boundary that starts epoch ``k`` are added during epoch ``k``.
Telemetry presents the antilog requests of clusters 0 to 7 in cluster order from cycle 0 of the
epoch on the low-priority port of the antilog arbiter. A request that is not accepted because
the limit stage holds the converter is presented again in the next cycle. Counter ``n`` is
updated on one clock edge, a fixed number of cycles after its request is accepted, and all 64 bits
change on that edge. Every counter of an epoch has been updated by cycle 32 of the epoch unless the
limit stage used the converter in cycles 0 to 31, and in every case by the end of the epoch.
Until the power model first publishes, the published powers are the zero word and add nothing.

Firmware reads a counter as two 32-bit words, the low word first. A read of ``ENERGY_LOn`` returns
bits 31:0 of counter ``n`` and copies bits 63:32 of the same value into one holding register,
which is shared by all eight counters. A read of any ``ENERGY_HIn`` returns the holding register.
Both words of a low-then-high pair therefore come from one value of the counter, even when the
counter is updated between the two reads. A read of the low word of another counter between the
two reads replaces the holding register. The holding register resets to 0.

Droop log
~~~~~~~~~

The droop log is a FIFO of 32 entries of 32 bits, held in a ``chb_ram_1r1w`` wrapper. An entry
has the layout of a droop record of the margin aggregator, listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``CLUSTER``
     - 31:29
     - Cluster of the event
   * - ``TIMESTAMP``
     - 28:6
     - Start time of the event, in units of 8 cycles, modulo 2^23
   * - ``MIN_CODE``
     - 5:0
     - Minimum margin code of the event

Telemetry takes one record from the aggregator in every cycle in which ``rec_valid_o`` is high
(``rec_ready_i`` is tied high), lowest cluster first among the pending records. A record taken in
cycle ``t`` is written to the log on the edge that ends cycle ``t`` and counts in
``DROOP_LOG_COUNT`` from cycle ``t + 1``. A record that arrives while the log holds 32 entries and
no entry is removed in the same cycle is dropped. An entry is removed only in the access phase of
a pop, so a record that meets a full log in the setup phase of a pop is dropped. No entry is ever
overwritten.

A read of ``DROOP_LOG_POP`` returns the oldest entry and removes it. The entry returned is the one
at the head of the log in the setup phase of the read, and it is removed on the edge that ends the
access phase. A read of ``DROOP_LOG_POP`` while the log is empty in the setup phase returns 0 and
removes nothing, even if a record is written in the setup phase. ``DROOP_LOG_COUNT`` gives the
number of entries held, 0 to 32, because every 32-bit pattern is a valid entry. A removal and a
write in the same cycle both take effect, also when the log is full, so the count is unchanged.

Lost records
~~~~~~~~~~~~

``DROOP_LOG_DROPS`` is a 16-bit counter that saturates at 0xFFFF. On the edge that ends each cycle
it adds the number of records lost in that cycle, which is the aggregator's lost-record count
``rec_lost_o`` plus 1 for a record dropped by a full log. Several records can be lost in one cycle,
because a full log and up to eight clusters restarting their events during the hand-over can meet.
Every droop event that ends therefore gives exactly one log entry or one count in
``DROOP_LOG_DROPS``, until the counter saturates. A write to ``DROOP_LOG_DROPS`` clears it, and a
clear in a cycle in which records are lost leaves the number lost in that cycle.

Interrupt sources
~~~~~~~~~~~~~~~~~

Telemetry drives two interrupt sources of the register block, listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Source
     - High in every cycle in which
   * - ``LOG_LEVEL``
     - ``DROOP_LOG_COUNT`` is at least ``DROOP_LOG_LEVEL`` and ``DROOP_LOG_LEVEL`` is not 0
   * - ``LOG_DROP``
     - at least one record is lost

``LOG_LEVEL`` is a level, so its status bit sets again after a clear while the log still holds at
least ``DROOP_LOG_LEVEL`` entries. Firmware empties the log below the level before it clears the
bit.

Registers
~~~~~~~~~

The telemetry registers are listed in the following table. Offsets are in bytes from the start of
the register space, and register ``n`` of a row is at the base offset plus ``8 n``. Every other
offset of 0xC00 to 0xCFF is undefined and returns PSLVERR.

=========== ============================ ====== =========== ========================================
Offset      Name                         Access Reset       Description
=========== ============================ ====== =========== ========================================
0xC00-0xC38 ``ENERGY_LO0-7``             RO     0x00000000  Energy counter bits 31:0, loads the hold
0xC04-0xC3C ``ENERGY_HI0-7``             RO     0x00000000  Holding register (counter bits 63:32)
0xC40       ``DROOP_LOG_POP``            RO     0x00000000  Oldest log entry, removed by the read
0xC44       ``DROOP_LOG_COUNT``          RO     0x00000000  Entries held, bits 5:0
0xC48       ``DROOP_LOG_DROPS``          WC     0x00000000  Lost records, bits 15:0, saturating
0xC4C       ``DROOP_LOG_LEVEL``          RW     0x00000010  Log level interrupt threshold, bits 5:0
=========== ============================ ====== =========== ========================================

A read of a telemetry register returns its contents in the setup phase, as for every register.
A write of a read-only telemetry register returns PSLVERR and has no effect, also no removal from
the log.

Collisions
~~~~~~~~~~

The outcome wherever two requests meet on one telemetry register or on the log in one cycle is
given in the following table.

=============================================== =========================================================
Meeting in one cycle                            Outcome
=============================================== =========================================================
Access phase of a pop and record, log not full  Both take effect. The count is unchanged.
Access phase of a pop and record, log full      Both take effect. Nothing is dropped.
Setup phase of a pop and record, log full       The record is dropped and counted. The pop removes the
                                                oldest entry.
Pop of a log empty in its setup phase and       The pop returns 0 and removes nothing. The record is
record in either phase                          written.
Record to a full log without a pop              The record is dropped and counted
Setup phase of a low-word read and counter      The read returns the low word before the update and the
update                                          holding register takes the high word before the update
Access phase of a low-word read and counter     As above, because the read returns the setup-phase value
update
Clear of ``DROOP_LOG_DROPS`` and lost records   The counter takes the number lost in that cycle
W1C of ``LOG_LEVEL`` or ``LOG_DROP`` status     The status bit stays set
and its source
Write of ``DROOP_LOG_LEVEL`` and a record       The new level applies from the next cycle
=============================================== =========================================================

Reset
~~~~~

Reset clears every energy counter, the holding register, the log pointers and count and the drop
counter, and loads ``DROOP_LOG_LEVEL`` with 16. The contents of the log storage are not reset and
are never visible, because an empty log returns 0. A transfer whose access phase falls in the
first cycle out of reset sees the wait state of the APB slave, a transfer that spans reset has no
effect, and no record is taken before the first cycle out of reset.
