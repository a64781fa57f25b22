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
only by reset. One adder serves all eight counters.

The powers published at the boundary that starts epoch ``k`` are added during epoch ``k``. Telemetry
presents the antilog requests of clusters 0 to 7 in cluster order from cycle 0 of the epoch on the
low-priority port of the antilog arbiter. A request that is not accepted because the limit stage
holds the converter is presented again in the next cycle. The response of a request accepted in
cycle ``a`` arrives in cycle ``a + 2``, and counter ``n`` is updated on the edge that ends cycle
``a + 3``. All 64 bits change on that edge. The adder takes the low 32 bits in the response cycle
and the carry into the high 32 bits in the cycle after it, because a 64-bit add does not fit one
cycle at the slow corner. When the limit stage leaves the converter free, counter ``n`` is updated
on the edge that ends cycle ``n + 3``, so every counter has its new value from cycle 11. This is
always the case at the top level, because the limit stage presents its antilog requests only from
about cycle 153 to the end of the epoch and never in cycles 0 to 10. The unit does not rely on it. A
refused request delays the updates that follow it, and the limit stage uses the converter in at most
eight cycles of an epoch, so every counter is still updated within the epoch. Until the power model
first publishes, the published powers are the zero word and add nothing.

Telemetry takes every antilog response whose ``src`` is ``ALOG_SRC_TELEMETRY``. The converter
returns responses in request order, so the responses of an epoch belong to clusters 0 to 7 in
turn. Bits 2:0 of the tag carry the cluster and are checked against that order by an assertion.
The limit controller takes only responses with ``src`` equal to ``ALOG_SRC_LIMIT``, so neither
unit sees the results of the other.

Firmware reads a counter as two 32-bit words, the low word first. A read of ``ENERGY_LOn`` returns
bits 31:0 of counter ``n`` and copies bits 63:32 of the same value into one holding register,
which is shared by all eight counters. A read of any ``ENERGY_HIn`` returns the holding register.
Both words of a low-then-high pair therefore come from one value of the counter, even when the
counter is updated between the two reads. A read of the low word of another counter between the
two reads replaces the holding register. The holding register resets to 0.

The holding register is loaded on the edge that ends the setup phase of the low-word read, which is
the edge on which the APB slave samples the low word. A read of ``ENERGY_HIn`` in the setup phase of
the next transfer therefore already sees the new high word.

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

Whether a pop removes an entry is decided in the last cycle before the access edge, which is the
cycle whose read data the transfer returns. The log removes the head entry on the access edge only
if it held an entry in that cycle. A write of ``DROOP_LOG_POP`` is refused and removes nothing.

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
     - Read data of the addressed word, 0 for an undefined word
   * - ``bus_error_o``
     - 1
     - out
     - Undefined word read, or write of a word that is not writable
   * - ``log_level_o``, ``log_drop_o``
     - 1 each
     - out
     - Interrupt sources ``LOG_LEVEL`` and ``LOG_DROP``

``bus_setup_i`` comes from ``chb_apb_slave`` (``bus_setup_o``), which raises it in the setup phase
of a read. It lets the holding register and the pop decision use the same cycle as the read data.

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

Reset clears every energy counter, the counter ring position, the antilog request and adder stages,
the holding register, the log pointers and count and the drop counter, and loads ``DROOP_LOG_LEVEL``
with 16. The contents of the log storage are not reset and are never visible, because an empty log
returns 0. A transfer whose access phase falls in the first cycle out of reset spans reset and has
no effect, and no record is taken before the first cycle out of reset.

Flops
~~~~~

The droop log is held in ``chb_ram_1r1w``, a flop array at this size (1,024 bits). Each of its 32
rows loads through its own ``chb_clock_gate``, so a row costs no enable mux, and the read port is
an AND-OR of the rows on the decoded head pointer.

The energy counters form a ring of eight 64-bit slots. Every update writes the new value into slot 7
and moves every other slot down by one, and after the eight updates of an epoch every counter is
back in the slot of its cluster. The ring position is the cluster held in slot 0. The responses
return in request order, so the responding cluster is the ring position, plus one when a write ends
the response cycle, and no count of outstanding requests is held. The whole ring loads through one
clock gate, as do the holding register and the drop counter, which makes 35 clock gates in all.

The adder reads the counter of the responding cluster from slot 0 or slot 1, and needs no other
select. The low-word add in the response cycle reads slot 1 when the adder stage is valid, which
is when a write of the previous response ends the response cycle, because that write moves the
responding counter from slot 1 to slot 0. It reads slot 0 in every other response cycle. The
high-word add in the cycle after the response always reads slot 0. The bus reads the ring through
one AND-OR select on the slot of the addressed cluster, which is the cluster minus the ring
position, modulo 8.

The library flops with a reset have an inverted output only. The holding register, the drop
counter and the even slots of the ring therefore hold the complement of their value, and the odd
slots hold the true value, so every slot loads from the output pin of the slot above it without an
inverter. The output pin of an even slot, of the holding register and of the drop counter gives the
true value, and the output pin of an odd slot gives the complement. The low-word adder inverts
slot 1 and takes slot 0 as it is, and the high-word add takes slot 0 as it is. The bus read inverts
the selected slot when it is odd, that is when the cluster minus the ring position is odd, and
takes an even slot as it is. The unit holds 1,644 flops (``make synth-units``), which are listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - State
     - Bits
     - Why
   * - Energy counters (8 x 64)
     - 512
     - 64-bit energy per cluster, reset to 0
   * - Holding register
     - 32
     - High word of the last low-word read
   * - Adder stage (valid, low sum, carry)
     - 34
     - Splits the 64-bit add over two cycles
   * - Ring position
     - 3
     - Cluster held in slot 0 of the counter ring
   * - Request valid and cluster
     - 4
     - Steps the antilog requests through the clusters
   * - Log storage (32 x 32)
     - 1,024
     - Log entries, not reset
   * - Log head and tail pointers (2 x 6)
     - 12
     - The extra bit tells a full log from an empty one, and the count is their difference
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
     - 1,644
     -

Test cases
~~~~~~~~~~

The testbench must cover the cases of the ring select listed in the following table, with every
counter compared against the reference model.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Expected
   * - Clusters with different powers (for example energies 1,000 and 10 and powers of 1 counter
       unit on clusters 0 and 1), back-to-back responses with the converter free of limit requests
     - Every counter equals the model in every epoch (11 for cluster 1 in the example, not 1,001)
   * - As above on the unit testbench, with ``alog_req_ready_i`` low in some of cycles 0 to 10 so
       that the telemetry requests are split. The limit stage never holds the converter in these
       cycles, so the case cannot be made at the top level.
     - Every counter equals the model in every epoch
   * - Reads of every ``ENERGY_LOn`` and ``ENERGY_HIn`` in cycles 3 to 10, while the ring position
       is not 0
     - Each read returns the counter of cluster n before or after its update, as given under
       collisions, for odd and even slots alike

The three cases are ``test_telemetry.EnergyRingDifferentPowers`` and
``test_telemetry.EnergyRingReadSweep`` of ``make top-telemetry`` and
``test_telemetry.test_energy_split_requests`` of ``make bench-telemetry``.
