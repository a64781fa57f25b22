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
1 us, also the energy of the epoch in counter units. The zero word adds 0, and the sign flag of a
published word is not used, so a negative word, which only a misprogrammed power model can give,
adds its magnitude. One epoch adds less than 2^32. The counters wrap modulo 2^64 and are cleared
only by reset.

The counters are held as 16 half-words of 32 bits in one ``chb_ram_1r1w`` register file, the low
half of counter ``n`` at word ``2n`` and the high half at word ``2n + 1``. One adder serves all eight
counters and adds the low half first and the high half one cycle later, with the carry held in
between, because a 64-bit add does not fit one cycle at the slow corner. Reset flops hold a written
flag per half-word, and a half-word whose flag is clear reads as 0, both to the adder and to the
bus. Reset clears the flags, which clears every counter, and the register file itself is never
reset.

The powers published at the boundary that starts epoch ``k`` are added during epoch ``k``.
Telemetry presents the antilog requests of clusters 0 to 7 in cluster order on the low-priority
port of the antilog arbiter, one request at a time. The request of cluster 0 is presented from
cycle 0 of the epoch, and the request of each following cluster from the cycle after the adder has
read the low half for the previous response. A request that is not accepted because the limit stage
holds the converter is presented again in the next cycle. The response of a request accepted in
cycle ``a`` arrives in cycle ``a + 2``, and the update of its counter takes three steps, listed in
the following table with their cycles when nothing delays them.

=========== ============================================================================
Cycle       Step
=========== ============================================================================
``a + 2``   Response taken into the adder register, low half read from the register file
``a + 3``   Low sum formed, low half written on the edge that ends the cycle, high half read
``a + 4``   High half plus the carry written on the edge that ends the cycle
=========== ============================================================================

The next request is presented from cycle ``a + 3``. When the limit stage leaves the converter free
and no bus read takes the register file port, the request of cluster ``n`` is accepted in cycle
``3n``, the low half of counter ``n`` is written on the edge that ends cycle ``3n + 3`` and the
high half on the edge that ends cycle ``3n + 4``, so a counter read set up in cycle ``3n + 4`` or
later returns the new value and every counter has it from cycle 25. The limit stage presents its
antilog requests only from about cycle 153 to the end of the epoch, so this is always the case at
the top level for counters that are not read during their update. The unit does not rely on it.

The register file has one read port, which serves the bus reads and the two reads of each update in
the following priority order:

#. the low-word read of a bus transfer in its setup phase,
#. the holding-register fetch that a high-word read forces in its setup phase (see below),
#. the low-half read or the high-half read of the update in progress,
#. a pending holding-register fetch, in any cycle the port is otherwise free.

A step of the update that loses the port waits one cycle. Setup phases never fall in two
consecutive cycles, so no step waits longer. Each bus read that takes the port while the update
needs it, and each refused request, delays the rest of the epoch's updates by one cycle. With the
converter free, counter ``n`` is updated by the edge that ends cycle ``4n + 5`` whatever the bus
traffic, so a read set up in cycle ``4n + 6`` or later returns the new value, and the last counter
is updated by cycle 33. The limit stage uses the converter in at most eight cycles of an epoch,
which moves the bound to cycle 41, well inside the epoch. Until the power model first publishes,
the published powers are the zero word and add nothing.

Telemetry takes every antilog response whose ``src`` is ``ALOG_SRC_TELEMETRY``. Only one telemetry
request is outstanding at a time, and bits 2:0 of the tag name the counter the response is added
to. An assertion checks that it is the cluster last requested. The limit controller takes only
responses with ``src`` equal to ``ALOG_SRC_LIMIT``, so neither unit sees the results of the other.

Firmware reads a counter as two 32-bit words, the low word first. A read of ``ENERGY_LOn`` returns
bits 31:0 of counter ``n`` as they stand in its setup phase, and leaves bits 63:32 of the same value
to be fetched into one holding register, which is shared by all eight counters. A read of any
``ENERGY_HIn`` returns the holding register. Both words of a low-then-high pair therefore come from
one value of the counter, even when the counter is updated between the two reads. A read of the low
word of another counter between the two reads replaces the holding register. The holding register
resets to 0.

The low-word read issues its register file read in the setup phase and returns the word in the
access phase. The high half is fetched by the first of the following: the update's own read of that
high half, a later cycle in which the port is free, or the setup phase of the next high-word read,
which then returns the fetched word directly. The update writes the low half of a counter in the
cycle of its high-half read, so a fetch that is still pending when the update reaches the counter
is served by that read and returns the high half before the update, which matches the low word. The
pair is one value in every case.

The outcome of a low-word read of a counter that is being updated is given in the following table,
where the update writes the low half on the edge that ends cycle ``L`` and the high half on the
edge that ends cycle ``L + 1``.

=========================== ==================================================================
Setup phase of the low read Words returned by the pair
=========================== ==================================================================
Cycle ``L - 1`` or earlier  Both words before the update
Cycle ``L``                 Does not occur. The read takes the port, and the update writes the
                            low half one cycle later, so the read returns the value before it.
Cycle ``L + 1``             The new low word, and the new high word, which the holding register
                            fetches in cycle ``L + 2`` or later
Cycle ``L + 2`` or later    Both words after the update
=========================== ==================================================================

Droop log
~~~~~~~~~

The droop log is a FIFO of 32 entries of 32 bits. The oldest entry is held in a head register and
up to 31 younger entries in a ``chb_ram_1r1w`` register file of 32 words, addressed by a read and a
write pointer. An entry has the layout of a droop record of the margin aggregator, listed in the following table.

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

Whether a pop removes an entry is decided from the count in the last cycle before the access edge,
which is the cycle whose read data the transfer returns. The log removes the head entry on the
access edge only if it held an entry in that cycle. A write of ``DROOP_LOG_POP`` is refused and
removes nothing.

A record is written straight into the head register when the head will be empty at the next edge
and the register file holds no entry, which includes the access phase of a pop of the last entry.
Every other record is written to the register file at the write pointer. A pop that leaves entries
in the register file issues the read of the oldest one in its access phase, and the head register
takes the read data on the next edge. In the cycle between, the head is the read data itself, so a
pop set up in that cycle returns it without wait states. Two pops cannot be closer, because a pop
takes a setup and an access phase. The register file is therefore read only at a word that the
count says holds an entry, and never at the word written in the same cycle, also when a pop meets a
record on an empty log, on a log of one entry or on a full log.

Lost records
~~~~~~~~~~~~

``DROOP_LOG_DROPS`` is a 16-bit counter that saturates at 0xFFFF. On the edge that ends each cycle
it adds the number of records lost in that cycle, which is the aggregator's lost-record count
``rec_lost_o`` (telemetry input ``rec_lost_i``, 4 bits) plus 1 for a record dropped by a full log.
Several records can be lost in one cycle, because a full log and up to eight clusters restarting
their events during the hand-over can meet. Every droop event that ends therefore gives exactly one
log entry or one count in ``DROOP_LOG_DROPS``, until the counter saturates. A write to
``DROOP_LOG_DROPS`` clears it, and a clear in a cycle in which records are lost leaves the number
lost in that cycle.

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
bit. Both sources are combinational in the cycle named, and the register block sets their status
bits on the edge that ends it. A level above 32 never raises ``LOG_LEVEL``.

Ports
~~~~~

The register block passes every transfer of the telemetry page (offsets 0xC00 to 0xCFF) to
telemetry as strobes with the word offset in the page. The strobes are only high for word-aligned
offsets, and the write strobe only for ``pstrb`` = 1111. The ports of ``chb_telemetry`` are listed
in the following table.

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
   * - ``epoch_last_i``
     - 1
     - in
     - High in cycle 319, starts the requests of the next epoch
   * - ``cluster_power_i``
     - 8 x 17
     - in
     - Published cluster powers (LNS) of the power sequencer
   * - ``alog_req_valid_o``
     - 1
     - out
     - Antilog request valid, low-priority port of the antilog arbiter
   * - ``alog_req_ready_i``
     - 1
     - in
     - Request accepted, low while the limit stage holds the converter
   * - ``alog_req_o``
     - ``chb_alog_req_t``
     - out
     - Cluster power, tag = cluster
   * - ``alog_rsp_valid_i``, ``alog_rsp_i``
     - 1, ``chb_alog_rsp_t``
     - in
     - Antilog responses of both sources
   * - ``rec_valid_i``, ``rec_i``
     - 1, ``chb_droop_rec_t``
     - in
     - Droop record of the margin aggregator, taken in every cycle in which it is valid
   * - ``rec_lost_i``
     - 4
     - in
     - Records lost by the aggregator in the cycle
   * - ``bus_setup_i``
     - 1
     - in
     - High in the setup phase of a read
   * - ``bus_read_i``, ``bus_write_i``
     - 1 each
     - in
     - One-cycle read and write strobes in the access phase
   * - ``bus_word_i``
     - 6
     - in
     - Word offset in the page (``paddr[7:2]``)
   * - ``bus_wdata_i``
     - 32
     - in
     - Write data
   * - ``bus_rdata_o``
     - 32
     - out
     - Read data of the addressed word in the setup phase, 0 for a counter word and an undefined
       word
   * - ``bus_late_o``
     - 1
     - out
     - High in the access phase of a counter word read, from a flop loaded in its setup phase
   * - ``bus_late_rdata_o``
     - 32
     - out
     - Read data of a counter word in the access phase of its read, 0 in every other cycle
   * - ``bus_error_o``
     - 1
     - out
     - Undefined word read, or write of a word that is not writable
   * - ``log_level_o``, ``log_drop_o``
     - 1 each
     - out
     - Interrupt sources ``LOG_LEVEL`` and ``LOG_DROP``

``bus_setup_i`` comes from ``chb_apb_slave`` (``bus_setup_o``), which raises it in the setup phase
of a read. It lets a counter read issue its register file read, and the holding register and the
pop decision use the same cycle as the read data. The counter words come from the register file one
cycle after the read, so telemetry raises ``bus_late_o`` and gives them on ``bus_late_rdata_o`` in
the access phase, and the register block selects them onto ``prdata`` in place of the read data
flop of ``chb_apb_slave`` (``telemetry_late_i`` and ``telemetry_late_rdata_i`` of the register
block). Both are driven from flops loaded in the setup phase and the register file's read data, so
no path runs from the APB inputs to ``prdata``. Every other
word is given on ``bus_rdata_o`` in the setup phase and passes through that flop as before, so all
telemetry reads complete without wait states.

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

A read of a telemetry register returns its contents in the setup phase, as for every register. For
the counter words this is the value read from the register file in the setup phase, which reaches
``prdata`` by the late path described under ports.
A write of a read-only telemetry register returns PSLVERR and has no effect, also no removal from
the log. A write with ``pstrb`` other than 1111 returns PSLVERR as everywhere in the register space.

Collisions
~~~~~~~~~~

The outcome of two requests on one telemetry register or on the log in one cycle is given in the
following table.

=============================================== =========================================================
Collision in one cycle                          Outcome
=============================================== =========================================================
Access phase of a pop and record, log not full  Both take effect. The count is unchanged.
Access phase of a pop and record, log full      Both take effect. Nothing is dropped.
Setup phase of a pop and record, log full       The record is dropped and counted. The pop removes the
                                                oldest entry.
Pop of a log empty in its setup phase and       The pop returns 0 and removes nothing. The record is
record in either phase                          written.
Record to a full log without a pop              The record is dropped and counted
Setup phase of a low-word read and the          The read takes the register file port. The low-half write
low-half write of an update                     waits one cycle, and the pair returns the value before
                                                the update.
Setup phase of a low-word read and the          The read returns the new low word, and the holding
high-half write of the same counter             register takes the new high word.
Access phase of a low-word read and an update   No collision, the read uses the port in its setup phase
                                                only
Setup phase of a high-word read with a fetch    The fetch takes the port, the update step waits one
pending and an update step                      cycle, and the read returns the fetched word
Clear of ``DROOP_LOG_DROPS`` and lost records   The counter takes the number lost in that cycle
W1C of ``LOG_LEVEL`` or ``LOG_DROP`` status     The status bit stays set
and its source
Write of ``DROOP_LOG_LEVEL`` and a record       The new level applies from the next cycle
=============================================== =========================================================

Reset
~~~~~

Reset clears the written flags of the counters, the antilog request, adder and update stages, the
holding register and its fetch, the head flag, log pointers and pop decision, and the drop counter,
and loads ``DROOP_LOG_LEVEL`` with 16. Neither register file is reset, and neither is accessed while
reset is asserted. A counter half-word whose written flag is clear reads as 0, also to the adder, so
a low-word read in the first cycle out of reset returns 0 and the first update adds its power to 0.
A log word is read only while the count says it holds an entry, and an empty log returns 0. The head
register is not reset either and is read only while it holds an entry. A transfer whose access
phase falls in the first cycle out of reset spans reset and has no effect, and no record is taken
before the first cycle out of reset.

Flops
~~~~~

The unit holds 165 flops beside its two register files (16 x 32 for the counters and 32 x 32 for
the log), and four clock gates, for the adder register, the holding register, the head register and
the drop counter. The flops are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - State
     - Bits
     - Why
   * - Request valid and cluster
     - 4
     - Steps the antilog requests through the clusters
   * - Request outstanding
     - 1
     - Holds the next request until the response is in
   * - Update step, cluster and high-half stage
     - 6
     - Schedules the reads and writes of one update
   * - Adder register and carry
     - 33
     - Response, then the low sum until it is written, then the carry added to the high half
   * - Counter written flags (16 x 1)
     - 16
     - A half-word never written since reset reads as 0
   * - Read written flag
     - 1
     - Written flag of the half-word read in the previous cycle
   * - Holding register
     - 32
     - High word of the last low-word read
   * - Fetch pending, its cluster and fetch stage
     - 5
     - High half still to be fetched into the holding register
   * - Head register
     - 32
     - Oldest log entry, not reset
   * - Head flag
     - 1
     - The log holds an entry, which is in the head register
   * - Log read and write pointers (2 x 5)
     - 10
     - Entries in the register file, their difference
   * - Refill stage
     - 1
     - The head takes the register file read data in this cycle
   * - Pop decision
     - 1
     - Log not empty in the cycle whose read data a pop returns
   * - ``DROOP_LOG_DROPS``
     - 16
     - Lost-record count
   * - ``DROOP_LOG_LEVEL``
     - 6
     - Log level threshold
   * - Total
     - 165
     -

The library flops with a reset have an inverted output only, so the holding register and the drop
counter hold the complement of their value. The count is the head flag plus the difference of the
log pointers.

Test cases
~~~~~~~~~~

The testbenches must cover the cases of the register files listed in the following table, with
every read compared against the reference model.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Expected
   * - A pop meeting a record write in its setup or access phase, on an empty log, a log of one
       and two entries and a full log
     - The outcomes of the collision table, the log drained in order, and no read of a word being
       written
   * - A second pop with its setup phase in the refill cycle and in each of the three cycles after
       it, on logs of 2, 3, 5 and 32 entries, with a record at each cycle from the first setup
       phase on or none
     - Both pops return the two oldest entries, and the log drains in order
   * - Long random record and pop traffic through every count from 0 to 32
     - Every read equals the model
   * - Low-word read in the first cycle out of reset, and in the first cycle after each counter's
       first update
     - 0, then the antilog of the power
   * - Low-then-high pair with the low-word setup phase in each cycle from ``L - 3`` to ``L + 3``
       around an update with a carry, the high word back to back or later
     - The value before the update up to cycle ``L``, after it from ``L + 1``, and the writes of
       the table above
   * - Low-word reads back to back through the updates of an epoch
     - Every low half written by cycle ``4n + 5``
   * - Clusters with different powers, back-to-back requests, and pairs read in cycles 1 to 10
     - Every counter equals the model in every epoch

The cases are ``test_pop_meets_record``, ``test_pop_refill_phases``, ``test_log_soak``,
``test_energy_reads_from_reset``, ``test_energy_read_in_update_cycles`` and
``test_energy_read_stream`` of ``make bench-telemetry``, and
``test_telemetry.EnergyRingDifferentPowers`` and ``test_telemetry.EnergyRingReadSweep`` of ``make
top-telemetry``. The register file wrapper model has its own bench, ``make bench-ram``.
