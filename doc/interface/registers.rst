Register block
--------------

Firmware reaches every setting, status bit and counter of the block through one APB4 slave. The
register space is 4 KiB (``paddr[11:0]``) of 32-bit registers at word-aligned offsets, grouped by
unit with room left for growth. Bits that a register does not define read as 0 and ignore writes. An
LNS word is held in bits 16:0 in the format of the data formats section, and a log field without
zero and sign flags (a ``LOG`` field) is a Q5.10 two's-complement value in bits 14:0. Signed fields
are two's complement and read back exactly as written. The unit sections name a setting by its field
in the settings structure in upper case (``thermal_cfg.hot_set`` is ``HOT_SET``), or by its register
where the register holds one field (``KEEP_SHORT``).

APB transfers
~~~~~~~~~~~~~

``pready`` is driven by a flop that is cleared by reset, so it is low while the block is in reset
and in the first cycle out of reset, and high from the second cycle out of reset onward. A transfer
whose setup phase falls in a cycle out of reset completes without wait states.

A transfer whose setup phase falls in reset, or that is in progress when reset is asserted, is held
by ``pready`` until the second cycle out of reset and then completes with PSLVERR and no effect. Its
read data is not defined. Such a transfer writes nothing, removes no droop log entry and loads no
holding register, because the state those effects depend on was lost in reset.

A write takes effect on the clock edge that ends its access phase, so the new value is seen by the
units and by a following read from the next cycle. A read returns the contents of the register
during its setup phase. Most read data is sampled on the clock edge that ends the setup phase. A
register held in a register file is read in the setup phase instead, and the registered data of the
file is driven onto ``prdata`` in the access phase (see late read data below). ``prdata`` is
defined only in the access phase of a read.

``pprot`` is ignored, and ``pstrb`` is ignored on reads. The following table gives the outcome of
each kind of transfer.

=========================================== ========= ========= ================================
Transfer                                    PSLVERR   Effect    Read data
=========================================== ========= ========= ================================
Read of a defined register                  0         none      register contents
Write of a writable register, pstrb = 1111  0         applied
Write with pstrb other than 1111            1         none
Write of a read-only register               1         none
Read or write of an undefined offset        1         none      0
=========================================== ========= ========= ================================

An undefined offset is any offset not listed in the register map or in the telemetry registers,
including the offsets with ``paddr[1:0]`` other than 0.

Unit ports
~~~~~~~~~~

The APB4 pins end in ``chb_apb_slave``, which passes each access phase to ``chb_regs`` as a
one-cycle read or write strobe on an internal register bus. It also raises a setup strobe in the
setup phase of a read, which the register block passes on to telemetry. The ports
of ``chb_regs`` towards the other units are listed in the following table.

========================== ====== ===================================================================
Port                       Dir    Description
========================== ====== ===================================================================
``epoch_last_i``           in     High in cycle 319, selects the boundary edge for a commit
``commit_hold_i``          in     A DVFS lower, frequency raise or core step is in flight, the table
                                  waits
``commit_pending_o``       out    A table commit is pending, towards the DVFS sequencer
``timestamp_i``            in     Cycle timestamp, read through ``TIMESTAMP``
``margin_cfg_o``           out    Margin settings, single copy
``droop_cfg_o``            out    Droop settings, single copy
``thermal_cfg_o``          out    Thermal settings, single copy
``act_cfg_o``              out    Activity settings, active copy
``power_cfg_o``            out    Power model settings held in flops, active copy
``limit_cfg_o``            out    Limit controller settings held in flops, active copy
``dvfs_cfg_o``             out    DVFS settings held in flops, active copy
``power_set_read_i``       in     Power model sequencer reads a word of the power settings file
``power_set_addr_i``       in     Word number, 0 or 1 (``PSET_*``)
``power_set_data_o``       out    23-bit active slot of the word read in the previous cycle
``limit_set_read_i``       in     Limit controller reads a word of the limit settings file
``limit_set_addr_i``       in     Word number, 0 to 15 (``LSET_*``)
``limit_set_data_o``       out    23-bit active slot of the word read in the previous cycle
``trim_cluster_i``         in     Cluster whose trims the DVFS engine takes in the next cycle
``trim_o``                 out    Active trims of the cluster named in the previous cycle
``code_cluster_i``         in     Cluster whose DVFS pins load on the edge that ends the cycle
``code_payload_i``         in     Core codes that load on that edge
``sensor_clear_o``         out    One-cycle clear of the invalid state per sensor
``fault_clear_o``          out    One-cycle clear of the fault per cluster
``*_status_i``             in     Unit status, read through the status registers and counted
``telemetry_*``            both   Setup, read and write strobes, word offset, write data, read data and
                                  PSLVERR of the telemetry page
``telemetry_late_i``       in     High in the access phase of a telemetry read whose data comes late
``telemetry_late_rdata_i`` in     Late read data of telemetry, valid in that access phase
``log_level_i``            in     Interrupt source ``LOG_LEVEL`` of telemetry
``log_drop_i``             in     Interrupt source ``LOG_DROP`` of telemetry
``irq_o``                  out    Interrupt, drives ``irq``
========================== ====== ===================================================================

The power and limit settings held in register files are not part of ``power_cfg_o`` and
``limit_cfg_o``. Their units read them one word at a time through the two read ports, as described
under settings in register files below. The settings structures keep only the fields listed as
settings in the computation settings table.

Late read data
~~~~~~~~~~~~~~

``chb_apb_slave`` registers the read data of ``chb_regs`` on the clock edge that ends the setup
phase, and that flop drives ``prdata`` in the access phase. A source whose data is a registered
read issued in the setup phase (a register file) has it only in the access phase. The register
block then raises ``bus_late_o`` in the access phase and drives the data on ``bus_late_rdata_o``,
and the slave selects it onto ``prdata`` in place of the flop. The contents are those of the
register in the setup phase, so the transfer keeps zero wait states and the rules of APB transfers
hold unchanged. PSLVERR is decided as for every other register.

Two sources use the late path. The register block raises it in the access phase of every read of a
setting held in the APB read file, from flops loaded in the setup phase, so that no path runs from
the APB inputs to ``prdata``. Telemetry raises ``telemetry_late_i`` with ``telemetry_late_rdata_i``
in the access phase of a read of its page whose data comes late. It must raise it only in the access
phase of a granted read of its page, which the register block asserts, and it must give the contents
of the register in the setup phase on this path too. The slave asserts that the late select is high
only in the access phase of a read.

Access types
~~~~~~~~~~~~

The access types used in the register tables are listed in the following table.

====== ====================================================================================
Type   Behaviour
====== ====================================================================================
RO     Read-only. A write returns PSLVERR.
RW     Read and write.
RWS    Read and write, shadowed. A write changes the programming copy, a read returns the
       programming copy, and the units see the active copy.
W1S    A write of 1 sets the bit and a write of 0 has no effect.
W1C    A write of 1 clears the bit and a write of 0 has no effect.
W1P    A read returns the state of the unit. A write of 1 gives a one-cycle clear pulse to the
       unit and a write of 0 has no effect.
WC     A write of any value clears the field.
====== ====================================================================================

Register map
~~~~~~~~~~~~

Offsets are in bytes. Where a row covers several registers, register ``n`` is at the base offset
plus ``4 n``. Reset values are those of the product configuration. Every shadowed register resets
its programming and its active copy to the same value. The registers are listed in the following
table.

=========== ============================ ====== =========== ========================================
Offset      Name                         Access Reset       Description
=========== ============================ ====== =========== ========================================
0x000       ``ID``                       RO     0x43484201  Block identifier
0x004       ``CTRL``                     W1S    0x00000000  Settings commit
0x008       ``TIMESTAMP``                RO     0x00000000  Cycle timestamp, low 32 bits
0x010       ``IRQ_STATUS``               W1C    0x00000000  Interrupt status
0x014       ``IRQ_ENABLE``               RW     0x00000000  Interrupt enable
0x018       ``LNS_STATUS``               W1C    0x00000000  LNS overflow and underflow, sticky
0x040-0x05C ``DROOP_COUNT0-7``           WC     0x00000000  Droop events per cluster
0x060       ``DVFS_TIMEOUT_COUNT``       WC     0x00000000  DVFS request timeouts
0x064       ``POWER_OVERRUN_COUNT``      WC     0x00000000  Power stage overruns
0x068       ``LIMIT_OVERRUN_COUNT``      WC     0x00000000  Limit stage overruns
0x100       ``MARGIN_DEBOUNCE``          RW     0x00000004  Warning debounce
0x120-0x13C ``MARGIN_THRESHOLD0-7``      RW     0x00000000  Margin thresholds per cluster
0x140       ``DROOP_LEVEL``              RW     0x00000000  Throttle levels of the droop sources
0x144       ``DROOP_TIMING``             RW     0x00200040  Release hold and dwell
0x148       ``DROOP_SLOT``               RW     0x00000008  Release slot length
0x180       ``THERMAL_CTRL``             RW     0x00040003  Filter, invalid limit, external pin
0x184       ``THERMAL_HOT``              RW     0x03FE03FE  Hot thresholds
0x188       ``THERMAL_CRIT``             RW     0x03FE03FE  Critical thresholds
0x200       ``ACT_MANTISSA``             RWS    0x00000000  Event weight mantissas
0x204       ``ACT_SHIFT``                RWS    0x00000000  Event weight shifts
0x300       ``POWER_SCALE``              RWS    0x00000000  Activity and voltage conversion
0x304       ``POWER_LEAK``               RWS    0x00000000  Leakage temperature and voltage terms
0x320       ``POWER_LOG_C``              RWS    0x00010000  Switched capacitance per core (LNS)
0x340       ``POWER_LEAK_A``             RWS    0x00010000  Leakage constant of a cluster (LNS)
0x400       ``LIMIT_CTRL``               RWS    0x00000000  Limit controller enable
0x404       ``LIMIT_SHORT``              RWS    0x00010000  Short-window power limit (LNS)
0x408       ``LIMIT_LONG``               RWS    0x00010000  Long-window power limit (LNS)
0x40C       ``ALPHA_SHORT``              RWS    0x00010000  Short-window alpha (LNS)
0x410       ``ALPHA_LONG``               RWS    0x00010000  Long-window alpha (LNS)
0x414       ``KEEP_SHORT``               RWS    0x00000000  Short-window 1 - alpha (LNS)
0x418       ``KEEP_LONG``                RWS    0x00000000  Long-window 1 - alpha (LNS)
0x41C       ``CURRENT_MAX``              RWS    0x00010000  Current limit per cluster (LNS)
0x420       ``LIMIT_GAIN``               RWS    0x00000000  Frequency law gain
0x424       ``LOG_F_HOT``                RWS    0x00001000  Hot frequency cap (LOG)
0x428       ``LOG_F_EXT``                RWS    0x00001000  External throttle frequency cap (LOG)
0x42C       ``LOG_F_SAFE``               RWS    0x00001000  Safe frequency (LOG)
0x440-0x45C ``WEIGHT0-7``                RWS    0x00000000  Budget weight per cluster (LNS)
0x460       ``LOG_F_MIN``                RWS    0x00000000  Minimum log frequency, every cluster
0x480       ``LOG_F_MAX``                RWS    0x00002000  Maximum log frequency, every cluster
0x500       ``DVFS_CTRL``                RWS    0x00000000  Manual mode and voltage slew
0x504       ``DVFS_TIMEOUT``             RWS    0x04000400  Voltage and PLL timeouts
0x508       ``DVFS_DRAIN``               RWS    0x00000400  Acknowledge drain time
0x50C       ``DVFS_CAP_RATIO``           RWS    0x00101010  Safe, hot and external ratios
0x510       ``MANUAL_RATIO_LO``          RWS    0x10101010  Manual ratios of clusters 0 to 3
0x514       ``MANUAL_RATIO_HI``          RWS    0x10101010  Manual ratios of clusters 4 to 7
0x518       ``DVFS_CORE``                RWS    0x00000400  Core step timeout base and slew
0x540-0x57C ``OP_POINT0-15``             RWS    0x000040FF  Operating-point table
0x580-0x58C ``CORE_TRIM0-3``             RWS    0x00000000  Core voltage trims, eight cores each
0x590       ``DVFS_DROPOUT``             RWS    0x00000000  Dropout of the core regulators
0x600       ``MARGIN_STATE``             RO     0x00000000  Warning, emergency and event end
0x620-0x63C ``MARGIN_LAST_EVENT0-7``     RO     0x00000000  Last droop event per cluster
0x640       ``DROOP_LEVEL_STATE``        RO     0x00000000  Droop level per cluster
0x644       ``DROOP_STRETCH``            RO     0x00000000  Clock stretch per cluster
0x680-0x69C ``THERMAL_TEMP0-7``          RO     0x00000000  Filtered temperature per sensor
0x6A0       ``THERMAL_STATE``            RO     0x00000000  Hot, critical, invalid, external
0x6A4       ``SENSOR_INVALID``           W1P    0x00000000  Invalid sensors and their clear
0x700-0x71C ``CLUSTER_POWER0-7``         RO     0x00010000  Cluster power (LNS)
0x720       ``DIE_POWER``                RO     0x00010000  Die power (LNS)
0x724       ``POWER_STATE``              RO     0x00000000  Power stage finish cycle and overrun
0x800       ``AVERAGE_SHORT``            RO     0x00400000  Short-window average
0x804       ``AVERAGE_LONG``             RO     0x00400000  Long-window average
0x808       ``HEADROOM_SHORT``           RO     0x00010000  Short-window headroom (LNS)
0x80C       ``HEADROOM_LONG``            RO     0x00010000  Long-window headroom (LNS)
0x810       ``LIMIT_STATE``              RO     0x00000000  Limit flags per window and cluster
0x814       ``LIMIT_FINISH``             RO     0x00000000  Limit stage finish cycle
0x820-0x83C ``LOG_F0-7``                 RO     0x00001000  Log frequency state per cluster
0x900       ``DVFS_RATIO_LO``            RO     0x10101010  Applied ratios of clusters 0 to 3
0x904       ``DVFS_RATIO_HI``            RO     0x10101010  Applied ratios of clusters 4 to 7
0x908       ``DVFS_VCODE_LO``            RO     0x40404040  Applied voltage codes of clusters 0 to 3
0x90C       ``DVFS_VCODE_HI``            RO     0x40404040  Applied voltage codes of clusters 4 to 7
0x910       ``DVFS_STATE``               RO     0x00000000  Busy, fault and stuck per cluster
0x914       ``DVFS_FAULT``               W1P    0x00000000  Faulted clusters and their clear
0x918       ``DVFS_CORE_REQ``            RO     0x00000000  Core requests
0x91C       ``DVFS_CORE_UNCERTAIN``      RO     0x00000000  Cores of uncertain voltage after a timeout
0x920-0x93C ``DVFS_CORE_VCODE0-7``       RO     0x40404040  Present core codes of cluster n
0x940       ``DVFS_CORE_CAUSE``          RO     0x00000000  Cores that caused the last DVFS event
0xC00-0xC4C Telemetry                                       Energy counters and droop log (telemetry)
=========== ============================ ====== =========== ========================================

A status register (offsets 0x600 to 0x9FF) shows what its unit presents, so its reset value is the
reset state of that unit. The table repeats those values for the product configuration. The power
words and headrooms reset to the zero word, the averages to the zero word with a zero extension,
the log frequencies to 4.0 and the applied ratios and voltage codes to the boot point.
``TIMESTAMP`` reads the timestamp of the timing base.

Settings commit
~~~~~~~~~~~~~~~

Fast-path settings (margin, droop and thermal registers at 0x100 to 0x1FF) have one copy each, and
a write is seen by the units from the cycle after its access phase. Computation settings (activity,
power, limit and DVFS registers at 0x200 to 0x5FF, access RWS) have a programming copy and an
active copy. Firmware writes the programming copies and then writes 1 to ``CTRL.COMMIT``.

The active copies form two banks. The operating-point table (``OP_POINT0-15``), the core trims
(``CORE_TRIM0-3``) and the dropout (``DVFS_DROPOUT``) are the table bank, and every other
computation setting is in the main bank. A write of 1 to ``COMMIT`` makes a main commit pending,
and it also makes a table commit pending when a table-bank register has been written since the
last table commit. In the rules below an ``OP_POINT`` write stands for a write of any table-bank
register. ``CTRL.COMMIT`` reads 1 from the cycle after the write until
the main commit has taken place, and ``CTRL.TABLE`` reads 1 while the table commit is pending. Only
an applied write counts as an ``OP_POINT`` write, so a write refused with PSLVERR does not. Reset
clears both pending commits and the record of ``OP_POINT`` writes.

A main commit takes place at the first boundary after the write. Every active copy of the main bank
held in flops loads its programming copy on the boundary edge, and every word of the power and limit
settings files with its written flag set changes its active slot on the same edge, so the units see
the new values from cycle 0 of the next epoch. A table commit takes place at the first boundary at
which ``commit_hold_i`` is low in cycle 319. The operating-point table and the dropout are loaded on
that boundary edge, and every trim register with its written flag set changes its active slot on
the same edge. While
``commit_hold_i`` is high in cycle 319 the table bank is not copied and the table commit stays
pending, and the main commit is made as usual.

``commit_pending_o`` is ``CTRL.TABLE`` and ``commit_hold_i`` comes from the DVFS sequencer, which
starts no rail lower, frequency raise or core step while a table commit is pending, apart from a
core step that restores a need at the running ratio, and holds the table commit while one is in
flight (see the table commit during a request in the DVFS sequencer). A table commit is therefore
made at most one epoch after the held requests in flight when ``COMMIT`` is set and at most one
restoring core step per cluster have ended, and a main commit at most one epoch after. The following rules apply to writes in the boundary
cycle (cycle 319):

* A write of 1 to ``COMMIT`` accepted in cycle 319 takes effect at the following boundary, 320
  cycles later. Commits already pending still happen on the boundary edge (a table commit unless
  held) and ``COMMIT`` reads 1 again from cycle 0. A table commit made on that edge counts as the
  last table commit for this write, which therefore makes no new table commit pending.
* A write of a programming copy accepted in cycle 319 is not part of a commit on that boundary
  edge. It joins the next commit, and an ``OP_POINT`` write in cycle 319 counts as written since
  the last table commit even when the table bank is loaded on that edge.

A write of a programming copy joins the pending commit of its bank. A main-bank write while only a
table commit is pending, and an ``OP_POINT`` write while only a main commit is pending, wait for the
next write of ``COMMIT``. Firmware must therefore wait for ``COMMIT`` to read 0 before it writes the
next main-bank group, and for ``TABLE`` to read 0 before it writes ``OP_POINT`` registers again, so
that a half-written group never meets a pending commit.

The active copies in flops have no reset of their own. They load the programming copies on every
clock edge while ``rst_n`` is low, so they hold the reset values when reset is released. The reset
synchronizer of the top level always gives at least one such edge. The settings files are not
loaded in reset, and their words read as reset values through the flags that reset clears.

Settings in register files
~~~~~~~~~~~~~~~~~~~~~~~~~~

The power model and limit controller settings that their units read one at a time, and the core
trims that the DVFS engine reads one cluster at a time, are held in register files
(``chb_regs_files``), with the words, slots and commit rules given under settings in register files
in the register-file storage section. There is one two-slot file per reader (``chb_regs_setfile``,
4 x 23 for the power model sequencer and 32 x 23 for the limit controller, and ``chb_regs_trims``,
8 x 32 for the DVFS engine) and one APB read file of 22 x 32 that holds the programming copies. Each
slot of a power or limit setting is a word of its own in its file, at word address ``2 * s + w`` for
slot ``s`` of setting word ``w`` in the power file and ``16 * s + w`` in the limit file. The trim
file holds both slots of one cluster in each word. Power words come first in the APB read file,
followed by the 16 limit words and the four trim registers. The rest of this section describes the
power and limit files, and the trim file is described under core trims in the register-file storage
section.

Each setting word of a two-slot file has a slot select, a written flag and a valid flag in flops
that reset clears. A write accepted in the access phase of an APB transfer is given the slot that
will not be active after the clock edge ending that cycle, and sets the written flag on that edge.
A main commit flips the select of every word with its written flag set, sets its valid flag and
clears its written flag. A write in cycle 319 therefore goes to the slot that is not active after
the flip, and its written flag stays set for the next commit. A unit read of word ``w`` in cycle
``t`` returns, in cycle ``t + 1``, the reset value of the setting while the valid flag of ``w`` is
clear and the slot named by the select in cycle ``t`` otherwise.

A write accepted in cycle ``t`` is stored in the file in cycle ``t + 1``, from one data register
that both files share because a write goes to one file only. In that cycle the select already names
the other slot, so the store never falls on the file word that the unit reads, which is the active
slot, and the macro never sees a read and a write of one word in the same cycle. This also holds for
a write in cycle 319 to a word that the commit flips on the same edge. The earliest commit that a
write joins is on the edge ending its store cycle (a write in cycle 318), so a slot is always stored
by the time it becomes active. The APB read file is written by every accepted write in its cycle of
acceptance and read only in the setup phase of a read, which never falls in the access phase of a
write.

An APB read of one of these settings returns the data of the APB read file, or the reset value of
the setting while the written and valid flags of its word are both clear, which is the case for a
word not written since reset. The flags cannot change between the setup and the access phase of a
read. The data goes to ``prdata`` through the late read path.

The register block asserts that the power model sequencer reads only words 0 and 1 and the limit
controller only words 0 to 15, and that no word of a file is written in a cycle in which it is read.
A reset in mid-traffic clears the flags and the store flag, so a write accepted in the last cycle
before reset is not stored, and every word reads its reset value until it is written and committed
again. The contents of the files are not reset and are never read before they are written again.

Interrupts
~~~~~~~~~~

Each interrupt source sets one bit of ``IRQ_STATUS`` on the clock edge that ends a cycle in which
the source is high. ``irq`` is a flop that is set while any bit of ``IRQ_STATUS`` and the same bit
of ``IRQ_ENABLE`` are both 1. A source that is high in cycle ``t`` is seen in ``IRQ_STATUS`` from
cycle ``t + 1`` and raises ``irq`` in cycle ``t + 2`` if enabled. A write of 1 to a status bit
clears it on the edge that ends the access phase, and ``irq`` falls one cycle later. The sources
are listed in the following table.

===== ======================== ==========================================================================
Bit   Field                    Source
===== ======================== ==========================================================================
0     ``DROOP_END``            A droop event ends in any cluster (margin aggregator event end)
1     ``EMERGENCY``            The emergency of any cluster rises (0 in one cycle, 1 in the next)
2     ``HOT``                  A thermal sensor rises to hot
3     ``CRITICAL``             A thermal sensor rises to critical
4     ``SENSOR_INVALID``       A thermal sensor becomes invalid
5     ``POWER_OVERRUN``        The power stage overruns
6     ``LIMIT_OVERRUN``        The limit stage overruns
7     ``LIMIT_EXCEEDED``       A window average rises above its limit
8     ``DVFS_FAULT``           The fault flag of a cluster rises
9     ``DVFS_TIMEOUT``         A DVFS request times out
10    ``LNS_OVERFLOW``         An LNS unit result overflows
11    ``LNS_UNDERFLOW``        An LNS unit result underflows
12    ``LOG_LEVEL``            The droop log holds at least ``DROOP_LOG_LEVEL`` entries (a level)
13    ``LOG_DROP``             A droop record is lost
===== ======================== ==========================================================================

The emergency edge is taken by the register block from the emergency status of each cluster,
whose previous value is 0 after reset. ``LOG_LEVEL`` is a level, and every other source is a
one-cycle pulse from its unit.

Counters
~~~~~~~~

Each event counter is 16 bits in bits 15:0 of its register. It is incremented on the edge that
ends every cycle in which its source is high, and holds at 0xFFFF. A write of any value clears it
on the edge that ends the access phase. The sources are listed in the following table.

=========================== =================================================================
Counter                     Source
=========================== =================================================================
``DROOP_COUNT0-7``          Droop event end of cluster ``n``
``DVFS_TIMEOUT_COUNT``      DVFS request timeout (any cluster)
``POWER_OVERRUN_COUNT``     Power stage overrun
``LIMIT_OVERRUN_COUNT``     Limit stage overrun
=========================== =================================================================

Collisions
~~~~~~~~~~

The outcome of an APB write that meets a hardware update in the same cycle is given in the
following table.

=============================================== =========================================================
Collision in one cycle                          Outcome
=============================================== =========================================================
W1C of an ``IRQ_STATUS`` bit and its source     The bit stays set
W1C of a ``LNS_STATUS`` bit and its source      The bit stays set
Clear of a counter and its source               The counter is 0, and the event is not counted
Write of ``COMMIT`` in cycle 319                As given in the settings commit rules
Write of a programming copy in cycle 319        As given in the settings commit rules
Write of a file word that its unit reads        The write is stored in a later cycle, in the slot that
                                                the unit does not read
Load of core codes and a read of that cluster   The read returns the codes from before the load
=============================================== =========================================================

Global registers
~~~~~~~~~~~~~~~~

The fields of the global registers are listed in the following table.

==================== ====== ============== ====== ========== ===============================================
Register             Bits   Field          Access Reset      Meaning
==================== ====== ============== ====== ========== ===============================================
``ID``               31:0   ``ID``         RO     0x43484201 Constant
``CTRL``             0      ``COMMIT``     W1S    0          Main commit pending
``CTRL``             1      ``TABLE``      RO     0          Table commit pending, writes ignored
``TIMESTAMP``        31:0   ``TIMESTAMP``  RO     0          Cycles since reset
``IRQ_STATUS``       13:0   see above      W1C    0          Interrupt status
``IRQ_ENABLE``       13:0   see above      RW     0          Interrupt enable, same bit order
``LNS_STATUS``       0      ``OVERFLOW``   W1C    0          An LNS result has overflowed since last clear
``LNS_STATUS``       1      ``UNDERFLOW``  W1C    0          An LNS result has underflowed since last clear
``DROOP_COUNT0-7``   15:0   ``COUNT``      WC     0          Event count, saturating
other counters       15:0   ``COUNT``      WC     0          Event count, saturating
==================== ====== ============== ====== ========== ===============================================

Fast-path settings
~~~~~~~~~~~~~~~~~~

The meaning of the margin, droop and thermal settings is given in the sections of those units. Their
fields are listed in the following table.

========================== ====== ==================== ====== ======== =================================
Register                   Bits   Field                Access Reset    Setting
========================== ====== ==================== ====== ======== =================================
``MARGIN_DEBOUNCE``        7:0    ``DEBOUNCE``         RW     4        ``margin_cfg.debounce``
``MARGIN_THRESHOLDn``      5:0    ``WARN``             RW     0        ``margin_cfg.warn_threshold[n]``
``MARGIN_THRESHOLDn``      13:8   ``EMERG``            RW     0        ``margin_cfg.emerg_threshold[n]``
``DROOP_LEVEL``            2:0    ``WARN_LEVEL``       RW     0        ``droop_cfg.warn_level``
``DROOP_LEVEL``            6:4    ``CRIT_LEVEL``       RW     0        ``droop_cfg.crit_level``
``DROOP_LEVEL``            10:8   ``EXT_LEVEL``        RW     0        ``droop_cfg.ext_level``
``DROOP_TIMING``           15:0   ``HOLD``             RW     64       ``droop_cfg.hold``
``DROOP_TIMING``           31:16  ``DWELL``            RW     32       ``droop_cfg.dwell``
``DROOP_SLOT``             7:0    ``SLOT_LEN``         RW     8        ``droop_cfg.slot_len``
``THERMAL_CTRL``           2:0    ``FILTER_SHIFT``     RW     3        ``thermal_cfg.filter_shift``
``THERMAL_CTRL``           4      ``EXT_IN_ENABLE``    RW     0        ``thermal_cfg.ext_in_enable``
``THERMAL_CTRL``           11:8   ``EXT_OUT_SELECT``   RW     0        ``thermal_cfg.ext_out_select``
``THERMAL_CTRL``           23:16  ``INVALID_LIMIT``    RW     4        ``thermal_cfg.invalid_limit``
``THERMAL_HOT``            9:0    ``SET``              RW     1022     ``thermal_cfg.hot_set``
``THERMAL_HOT``            25:16  ``CLEAR``            RW     1022     ``thermal_cfg.hot_clear``
``THERMAL_CRIT``           9:0    ``SET``              RW     1022     ``thermal_cfg.crit_set``
``THERMAL_CRIT``           25:16  ``CLEAR``            RW     1022     ``thermal_cfg.crit_clear``
========================== ====== ==================== ====== ======== =================================

Computation settings
~~~~~~~~~~~~~~~~~~~~

Index ``n`` is the cluster for per-cluster registers, ``e`` the event and ``i`` the operating
point. The meaning of the shadowed settings is given in the sections of the activity accumulator,
power sequencer, limit controller and DVFS sequencer. Their fields are listed in the following
table.

========================== ============== ==================== ====== ======== =======================================
Register                   Bits           Field                Access Reset    Setting
========================== ============== ==================== ====== ======== =======================================
``ACT_MANTISSA``           4e+3:4e        ``MANTISSA_e``       RWS    0        ``act_cfg.mantissa[e]``
``ACT_SHIFT``              4e+2:4e        ``SHIFT_e``          RWS    0        ``act_cfg.shift[e]``
``POWER_SCALE``            5:0            ``ACT_EXPONENT``     RWS    0        ``power_cfg.act_exponent`` (signed)
``POWER_SCALE``            13:8           ``VOLT_EXPONENT``    RWS    0        ``power_cfg.volt_exponent`` (signed)
``POWER_SCALE``            23:16          ``VOLT_OFFSET``      RWS    0        ``power_cfg.volt_offset``
``POWER_LEAK``             7:0            ``B_COEF``           RWS    0        ``power_cfg.leak_b_coef`` (signed)
``POWER_LEAK``             11:8           ``B_SHIFT``          RWS    0        ``power_cfg.leak_b_shift``
``POWER_LEAK``             23:16          ``C_COEF``           RWS    0        ``power_cfg.leak_c_coef`` (signed)
``POWER_LEAK``             27:24          ``C_SHIFT``          RWS    0        ``power_cfg.leak_c_shift``
``POWER_LOG_C``            16:0           ``LNS``              RWS    zero     Power file word ``PSET_LOG_C``
``POWER_LEAK_A``           16:0           ``LNS``              RWS    zero     Power file word ``PSET_LEAK_A``
``LIMIT_CTRL``             0              ``ENABLE``           RWS    0        ``limit_cfg.enable``
``LIMIT_SHORT``            16:0           ``LNS``              RWS    zero     Limit file word ``LSET_LIMIT``
``LIMIT_LONG``             16:0           ``LNS``              RWS    zero     Limit file word ``LSET_LIMIT`` + 1
``ALPHA_SHORT``            16:0           ``LNS``              RWS    zero     Limit file word ``LSET_ALPHA``
``ALPHA_LONG``             16:0           ``LNS``              RWS    zero     Limit file word ``LSET_ALPHA`` + 1
``KEEP_SHORT``             16:0           ``LNS``              RWS    1.0      Limit file word ``LSET_KEEP``
``KEEP_LONG``              16:0           ``LNS``              RWS    1.0      Limit file word ``LSET_KEEP`` + 1
``CURRENT_MAX``            16:0           ``LNS``              RWS    zero     Limit file word ``LSET_CURRENT_MAX``
``LIMIT_GAIN``             7:0            ``COEF``             RWS    0        ``LSET_GAIN`` bits 7:0 (signed)
``LIMIT_GAIN``             11:8           ``SHIFT``            RWS    0        ``LSET_GAIN`` bits 11:8
``LOG_F_HOT``              14:0           ``LOG``              RWS    4.0      ``limit_cfg.log_f_hot``
``LOG_F_EXT``              14:0           ``LOG``              RWS    4.0      ``limit_cfg.log_f_ext``
``LOG_F_SAFE``             14:0           ``LOG``              RWS    4.0      ``limit_cfg.log_f_safe``
``WEIGHTn``                16:0           ``LNS``              RWS    1.0      Limit file word ``LSET_WEIGHT`` + n
``LOG_F_MIN``              14:0           ``LOG``              RWS    0.0      ``limit_cfg.log_f_min``
``LOG_F_MAX``              14:0           ``LOG``              RWS    8.0      ``limit_cfg.log_f_max``
``DVFS_CTRL``              0              ``MANUAL_ENABLE``    RWS    0        ``dvfs_cfg.manual_enable``
``DVFS_CTRL``              6:4            ``VOLT_SLEW``        RWS    0        ``dvfs_cfg.volt_slew``
``DVFS_TIMEOUT``           15:0           ``VOLT``             RWS    1024     ``dvfs_cfg.volt_timeout``
``DVFS_TIMEOUT``           31:16          ``PLL``              RWS    1024     ``dvfs_cfg.pll_timeout``
``DVFS_DRAIN``             15:0           ``DRAIN_TIME``       RWS    1024     ``dvfs_cfg.drain_time``
``DVFS_CORE``              15:0           ``CORE_TIMEOUT``     RWS    1024     ``dvfs_cfg.core_timeout``
``DVFS_CORE``              18:16          ``CORE_SLEW``        RWS    0        ``dvfs_cfg.core_slew``
``DVFS_CAP_RATIO``         7:0            ``SAFE``             RWS    16       ``dvfs_cfg.safe_ratio``
``DVFS_CAP_RATIO``         15:8           ``HOT``              RWS    16       ``dvfs_cfg.hot_ratio``
``DVFS_CAP_RATIO``         23:16          ``EXT``              RWS    16       ``dvfs_cfg.ext_ratio``
``MANUAL_RATIO_LO``        8n+7:8n        ``RATIO_n``          RWS    16       ``dvfs_cfg.manual_ratio[n]``
``MANUAL_RATIO_HI``        8n-25:8n-32    ``RATIO_n``          RWS    16       ``dvfs_cfg.manual_ratio[n]``, n = 4 to 7
``OP_POINTi``              7:0            ``RATIO``            RWS    255      ``dvfs_cfg.op_ratio[i]``
``OP_POINTi``              15:8           ``VCODE``            RWS    64       ``dvfs_cfg.op_vcode[i]``
``CORE_TRIMj``             4i+3:4i        ``TRIM_i``           RWS    0        Trim of core 8j+i, trim file (signed)
``DVFS_DROPOUT``           5:0            ``DROPOUT``          RWS    0        ``dvfs_cfg.dropout``
========================== ============== ==================== ====== ======== =======================================

An LNS reset value of zero is the word 0x10000 (zero flag set) and 1.0 is 0x00000. A ``LOG`` reset
value of 4.0 is 0x1000 and 8.0 is 0x2000. The ratio and voltage code resets are the boot ratio and
boot voltage code of the configuration. The resets leave the block inert. The limit controller and
manual mode are off, every margin threshold is 0, the thermal thresholds are 1022, which a valid
code never exceeds, and every operating point asks for ratio 255 at the boot voltage.

Status registers
~~~~~~~~~~~~~~~~

The status registers show the status outputs of the units as they are in the setup phase of the
read. Their fields are listed in the following table, and their meaning is given in the sections of
the units.

========================== ============== ==================== ====== ===========================================
Register                   Bits           Field                Access Status
========================== ============== ==================== ====== ===========================================
``MARGIN_STATE``           7:0            ``WARNING``          RO     ``margin_status.warning``
``MARGIN_STATE``           15:8           ``EMERGENCY``        RO     ``margin_status.emergency``
``MARGIN_STATE``           23:16          ``EVENT_END``        RO     ``margin_status.event_end``
``MARGIN_LAST_EVENTn``     5:0            ``MIN_CODE``         RO     ``margin_status.last_event[n]``, minimum code
``MARGIN_LAST_EVENTn``     28:6           ``TIMESTAMP``        RO     ``margin_status.last_event[n]``, start time
``DROOP_LEVEL_STATE``      4n+2:4n        ``LEVEL_n``          RO     ``droop_status.level[n]``
``DROOP_STRETCH``          7:0            ``STRETCH``          RO     ``droop_status.stretch``
``THERMAL_TEMPn``          9:0            ``TEMPERATURE``      RO     ``thermal_status.temperature[n]``
``THERMAL_STATE``          7:0            ``HOT``              RO     ``thermal_status.hot``
``THERMAL_STATE``          15:8           ``CRITICAL``         RO     ``thermal_status.critical``
``THERMAL_STATE``          23:16          ``INVALID``          RO     ``thermal_status.invalid``
``THERMAL_STATE``          24             ``EXT_ACTIVE``       RO     ``thermal_status.ext_active``
``THERMAL_STATE``          25             ``HOT_RISE``         RO     ``thermal_status.hot_rise``
``THERMAL_STATE``          26             ``CRIT_RISE``        RO     ``thermal_status.crit_rise``
``THERMAL_STATE``          27             ``INVALID_RISE``     RO     ``thermal_status.invalid_rise``
``SENSOR_INVALID``         7:0            ``INVALID``          W1P    ``thermal_status.invalid``, clear pulse
``CLUSTER_POWERn``         16:0           ``LNS``              RO     ``power_status.cluster_power[n]``
``DIE_POWER``              16:0           ``LNS``              RO     ``power_status.die_power``
``POWER_STATE``            8:0            ``FINISH_CYCLE``     RO     ``power_status.finish_cycle``
``POWER_STATE``            16             ``OVERRUN``          RO     ``power_status.overrun``
``AVERAGE_SHORT``          22:0           ``AVERAGE``          RO     ``limit_status.average[0]``
``AVERAGE_LONG``           22:0           ``AVERAGE``          RO     ``limit_status.average[1]``
``HEADROOM_SHORT``         16:0           ``LNS``              RO     ``limit_status.headroom[0]``
``HEADROOM_LONG``          16:0           ``LNS``              RO     ``limit_status.headroom[1]``
``LIMIT_STATE``            1:0            ``EXCEEDED``         RO     ``limit_status.exceeded``, bit 0 short
``LIMIT_STATE``            2              ``EXCEEDED_RISE``    RO     ``limit_status.exceeded_rise``
``LIMIT_STATE``            3              ``OVERRUN``          RO     ``limit_status.overrun``
``LIMIT_STATE``            15:8           ``CLAMPED``          RO     ``limit_status.clamped``
``LIMIT_STATE``            23:16          ``CURRENT_LIMITED``  RO     ``limit_status.current_limited``
``LIMIT_FINISH``           8:0            ``FINISH_CYCLE``     RO     ``limit_status.finish_cycle``
``LOG_Fn``                 14:0           ``LOG``              RO     ``limit_status.log_f[n]``
``DVFS_RATIO_LO``          8n+7:8n        ``RATIO_n``          RO     ``dvfs_status.ratio[n]``, n = 0 to 3
``DVFS_RATIO_HI``          8n-25:8n-32    ``RATIO_n``          RO     ``dvfs_status.ratio[n]``, n = 4 to 7
``DVFS_VCODE_LO``          8n+7:8n        ``VCODE_n``          RO     ``dvfs_status.vcode[n]``, n = 0 to 3
``DVFS_VCODE_HI``          8n-25:8n-32    ``VCODE_n``          RO     ``dvfs_status.vcode[n]``, n = 4 to 7
``DVFS_STATE``             7:0            ``BUSY``             RO     ``dvfs_status.busy``
``DVFS_STATE``             15:8           ``FAULT``            RO     ``dvfs_status.fault``
``DVFS_STATE``             23:16          ``STUCK``            RO     ``dvfs_status.stuck``
``DVFS_STATE``             24             ``TIMEOUT``          RO     ``dvfs_status.timeout_pulse``
``DVFS_STATE``             25             ``FAULT_RISE``       RO     ``dvfs_status.fault_rise``
``DVFS_FAULT``             7:0            ``FAULT``            W1P    ``dvfs_status.fault``, clear pulse
``DVFS_CORE_REQ``          31:0           ``REQ``              RO     ``dvfs_status.core_req``, bit n core n
``DVFS_CORE_UNCERTAIN``    31:0           ``UNCERTAIN``        RO     ``dvfs_status.core_uncertain``
``DVFS_CORE_VCODEn``       8i+7:8i        ``VCODE_i``          RO     Present code of core 4n+i, core-code copy
``DVFS_CORE_CAUSE``        31:0           ``CAUSE``            RO     ``dvfs_status.core_cause``
========================== ============== ==================== ====== ===========================================

The core codes are read from a register-file copy that follows the loads of the DVFS engine's pins
(see core codes in the register-file storage section), and they read exactly as the pins hold them
in the setup phase. The averages are in the extended format given in the status table of the limit
controller. A write of 1 to bit ``n`` of ``SENSOR_INVALID`` drives ``sensor_clear[n]`` high for the
one cycle after the access phase, and the thermal unit then clears the invalid state of sensor
``n``. ``DVFS_FAULT`` drives ``fault_clear[n]`` to the DVFS sequencer in the same way. Either bit
reads 1 until the unit has cleared its state.

Flop inventory
~~~~~~~~~~~~~~

Every flop of ``chb_regs`` and ``chb_apb_slave`` holds state that firmware or a unit needs later.
Settings whose registers define fewer than 32 bits keep only their defined bits. The state is
listed in the following table, which holds 1,886 bits. ``make synth-units`` counts the flops of
``chb_regs`` in the register block and those of ``chb_apb_slave`` with the top level, into which
the slave is flattened. The 22 settings held in register files (429 bits of each copy) and the core
codes are not flops. They take five register-file macros, the power settings file (4 x 23), the
limit settings file (32 x 23), the trim file (8 x 32), the APB read file (22 x 32) and the core-code
copy (8 x 32).

=============================== ====== ==============================================================
State                           Bits   Why it is held
=============================== ====== ==============================================================
Fast-path words                 209    Single-copy settings, read back and driven to the units
Programming copies              597    Shadowed settings in flops as written, returned by reads
Active copies, main bank        335    Main-bank settings in flops in force, loaded only by a main
                                       commit
Active copies, table bank       262    Operating-point table and dropout in force, loaded only by a
                                       table commit
``CTRL.COMMIT``                 1      Main commit request until the next boundary
``CTRL.TABLE``                  1      Table commit request until a boundary without a hold
Table bank written              1      A table-bank write since the last table commit
Settings file flags             66     Slot select, written and valid flag of each of the 22 file
                                       words
Settings stores                 44     Data of the last accepted write (32), shared by the three
                                       files, per settings file a store flag and the word number (2
                                       and 5 bits), and for the trims the clusters still to store,
                                       the register and the slot (5 bits)
Settings read ports             48     Reset value of the word read at each read port, and whether
                                       the next cycle takes the file data instead
Trim read port                  4      Cluster read in the last cycle and whether its trims were
                                       still to be stored
Late read select                7      A settings file read in the setup phase, its APB read file
                                       word and whether that word has been written since reset
Core-code buffer                36     Cluster and codes of the last pin load, and whether a load has
                                       been made since reset
Core codes written              8      A word of the core-code copy written since reset
Core-code late read             2      A core-code word read from the file in the setup phase, or
                                       its boot codes
``IRQ_STATUS``, ``IRQ_ENABLE``  28     Sticky interrupt status and its enables
``irq``                         1      Registered interrupt output
``LNS_STATUS``                  2      Sticky overflow and underflow
Emergency of the last cycle     8      Rising-edge detection of the emergency source per cluster
Clear pulses                    16     ``sensor_clear`` and ``fault_clear`` in the cycle after the write
Event counters                  176    Eleven saturating 16-bit counters
``pready``                      1      Low in reset and in the first cycle out of reset
Setup seen                      1      Setup phase seen out of reset, so a transfer across reset is
                                       refused
Read data                       32     Word addressed in the setup phase, driven in the access phase
Total                           1,886
=============================== ====== ==============================================================
