Register-file storage
---------------------

Arrays that are written at most one word per cycle and read at most one word per cycle are held in
one-write one-read register files, and so are the computation settings that one unit reads one word
at a time. Each register file sits behind ``chb_ram_1r1w``. In the ASAP7 build the wrapper is the
platform's ``fakeregfile_32x46`` macro (32 words of 46 bits), and elsewhere it is the project's own
model of that macro. The unit sections describe how each pipeline is timed around the read latency.

Register file wrapper
~~~~~~~~~~~~~~~~~~~~~

The wrapper has one clock for both ports. Its ports are listed in the following table.

==================== ======= ==================================================================
Port                 Dir     Description
==================== ======= ==================================================================
``write_en_i``       in      Write the bits of ``write_mask_i`` on the clock edge
``write_addr_i``     in      Word written
``write_mask_i``     in      Bit write mask, 1 writes the bit
``write_data_i``     in      Write data
``read_en_i``        in      Read the word at ``read_addr_i``
``read_addr_i``      in      Word read
``read_data_o``      out     Word read in the previous cycle, registered
==================== ======= ==================================================================

A write changes the masked bits of one word on the clock edge that ends the cycle of the write. A
read registers the word on the clock edge that ends the cycle of the read, so the data is on
``read_data_o`` in the next cycle and is valid for that cycle only. The model gives X for a bit that
has not been written since power-up and for every bit in a cycle after one without a read, because
the macro has no reset and does not hold its read data. A word must never be read in the cycle in
which it is written, because the macro gives no defined data for it. The model asserts this rule,
and every user below states how it keeps it.

The wrapper instantiates the macro when ``CHB_RAM_MACRO`` is defined, which the flow configuration
does, and the model otherwise. An array wider than 46 bits or deeper than 32 words is an elaboration
error in the macro build. The gate-level testbench has its own model of the macro cell with the same
behaviour, because the platform's simulation model merges written data into the word.

Arrays in register files
~~~~~~~~~~~~~~~~~~~~~~~~

The following table lists every register file of the block, its size, its ports and how a word that
has not been written since reset is read.

=========================== ============= ======================================= ===================================
Array                       Words x bits  Written and read                        Word not written since reset
=========================== ============= ======================================= ===================================
Droop log entries           32 x 32       Record at the tail, oldest after the    Read only while the count says it
                                          head register at the head               holds an entry
Energy counters             16 x 32       Low half then high half of the visited  Read as 0 through a written flag
                                          counter, once per epoch each            per half-word in reset flops
Activity partial sums       32 x 24       Read in the cycle after the core's      Never read, the first visit of a
                                          visit, written two cycles later         window starts from zero
Power model log activities  32 x 16       One window sum per cycle, read by the   Read only after it has been written
                                          operand schedule                        for the run that reads it
Power model stores          see power     Per-cluster factors and partial sums    Read only after the stage has
                                                                                  written it in the same run
Limit controller bank       see limit     Per-cluster values beside ``log f``     See the limit controller
Power model settings        4 x 23        One slot of one setting per word        Reset value of the setting
Limit controller settings   32 x 23       One slot of one setting per word        Reset value of the setting
Core trims                  8 x 32        Both slots of one cluster's trims per   Reset value 0 through the valid
                                          word, read by the DVFS engine           flag of the setting
Settings read by APB        22 x 32       Last written value of each setting      Reset value of the setting
Core codes                  8 x 32        Present codes of one cluster per word,  Boot codes through a written flag
                                          written as the DVFS pins load           per word in reset flops
=========================== ============= ======================================= ===================================

Settings in register files
~~~~~~~~~~~~~~~~~~~~~~~~~~

The computation settings that the power model sequencer, the limit controller and the DVFS engine
read one part at a time are held in three register files of the register block, one per reader. The
following table lists the settings. Every other computation setting keeps its programming and active
copies in flops, and so do the fast-path settings, the activity weights, the operating-point table
and the dropout, because their units read them in parallel.

================= ======= ================================ =========================================
File              Number  Setting                          Slot bits
================= ======= ================================ =========================================
Power model       0       ``LOG_C``                        16:0
Power model       1       ``LEAK_A``                       16:0
Limit controller  0, 1    ``LIMIT_SHORT``, ``LIMIT_LONG``  16:0
Limit controller  2, 3    ``ALPHA_SHORT``, ``ALPHA_LONG``  16:0
Limit controller  4, 5    ``KEEP_SHORT``, ``KEEP_LONG``    16:0
Limit controller  6       ``CURRENT_MAX``                  16:0
Limit controller  7       ``LIMIT_GAIN``                   11:0 (``COEF`` in 7:0, ``SHIFT`` in 11:8)
Limit controller  8-15    ``WEIGHT0-7``                    16:0
Core trims        0-3     ``CORE_TRIM0-3``                 31:0, clusters 2w and 2w + 1
================= ======= ================================ =========================================

Each setting has two 23-bit slots, the active copy and the programming copy, held in two words of
its file (words ``w`` and ``w + 2`` in the power file, ``w`` and ``w + 16`` in the limit file).
Reset flops hold, per setting, a slot select that names the active slot, a written flag that marks a
programming write since the last commit, and a valid flag that says the active slot has been loaded
since reset. An APB write of the setting is given the slot that the select does not name, and its
written flag is set, in the cycle in which the write is accepted. A main commit flips the select of
every setting whose written flag is set, sets its valid flag and clears its written flag, all on the
boundary edge, so a commit copies nothing and is atomic for the whole group. A write accepted in
cycle 319 is not part of a commit on that edge. It is given the slot that is not active after that
edge, and its written flag stays set for the next commit. A read by the unit returns the active
slot, or the reset value of the setting while the valid flag is clear. The settings keep the reset
values and the register map of the register block section.

A unit reads a settings file through a read port of ``chb_regs``. It raises the read strobe with a
setting number in cycle ``t`` and takes the 23-bit slot in cycle ``t + 1``. The slot is the value
active in cycle ``t``, so a read in cycle 319 returns the setting of the ending epoch. A unit may
read a defined setting in any cycle, including one that firmware writes in the same cycle. The power
model sequencer reads only settings 0 and 1 and the limit controller only settings 0 to 15, which
the register block asserts. The register block stores an accepted write in the next cycle, in the
slot that the select names as inactive from that cycle on, so it never writes the file word that
the unit reads in the same cycle, and the store never changes what the unit or firmware reads. Its
ports are listed in the following table.

========================== ====== ====== ============================================================
Port                       Width  Dir    Description
========================== ====== ====== ============================================================
``power_set_read_i``       1      in     Power model sequencer reads a setting of its file
``power_set_addr_i``       5      in     Setting number
``power_set_data_o``       23     out    Active slot of the setting read in the previous cycle
``limit_set_read_i``       1      in     Limit controller reads a setting of its file
``limit_set_addr_i``       5      in     Setting number
``limit_set_data_o``       23     out    Active slot of the setting read in the previous cycle
========================== ====== ====== ============================================================

Firmware reads the programming copy of a setting, which is the last value written since reset, or
the reset value. This is the written slot while the written flag is set and the active slot
otherwise. These reads are served by a separate APB read file that every accepted write of these
settings also updates, so the units' read ports are never blocked. The file is read in the setup
phase of the transfer, and its data reaches ``prdata`` in the access phase, with the contents of the
register in the setup phase as for every register. APB transfers keep zero wait states.

Core trims
~~~~~~~~~~

The 32 core trims (``CORE_TRIM0-3``) are table-bank settings with the two-slot rules above, with one
difference. The table commit, which waits for a boundary without ``commit_hold_i``, flips their
selects instead of the main commit. The flags are kept per register, so a register and its two
clusters always change slot together. The trim file holds one word per cluster, with the four trims
of the cluster in bits 15:0 for slot 0 and bits 31:16 for slot 1, so one read gives both slots of
a cluster. Trim ``i`` of a cluster (core ``4c + i``) is in bits ``4i + 3`` to ``4i`` of its slot.

The DVFS engine reads the trims of one cluster per cycle through the ports in the following table.

==================== ====== ====== ===============================================================
Port                 Width  Dir    Description
==================== ====== ====== ===============================================================
``trim_cluster_i``   3      in     Cluster whose trims the engine takes in the next cycle
``trim_o``           16     out    Active trims of the cluster named in the previous cycle
==================== ====== ====== ===============================================================

The cluster named in cycle ``s`` is read from the file in cycle ``s``, and ``trim_o`` gives its
trims in cycle ``s + 1``. The slot is chosen by the flags of cycle ``s + 1``, so a table commit on
edge ``s`` is seen by a read made in cycle ``s``. A register whose valid flag is clear gives 0 in
every trim. The engine names the clusters in turn, one per cycle, which the stores below rely on,
and the register block asserts that every write is stored within the two cycles that this order
gives.

An APB write of a trim register is given the slot that is not active after the edge that ends its
access phase, and it is stored one cluster at a time in the two following cycles. The data comes
from the store register that the settings files share, which loads only on an accepted write. A
cluster is not stored in a cycle in which the engine reads it. The lower cluster of the register
goes first unless it is read in that cycle. With the clusters read in turn, both are stored by the
second cycle after acceptance, which is before the next APB write can be accepted, and the macro
never sees a read and a write of one word in a cycle.

A write accepted in cycle 318 while a table commit is pending joins that commit, and its second
cluster may then be stored in cycle 0 after the edge that made its slot active. A read of that
cluster in cycle 319 would find the old contents of the slot, so in cycle 0 the trims are taken
from the store register instead of the file. The same bypass serves any read of a cluster that is
still to be stored when its slot is active in the next cycle.

Core codes
~~~~~~~~~~

Firmware reads the present core codes (``DVFS_CORE_VCODE0-7``) from a copy that the register block
keeps in a register file, one word per cluster in the layout of the register. The DVFS engine loads
the pins of one cluster on every clock edge out of reset, including the warm-up cycles, and gives
the cluster and the codes that load on the edge through the ports in the following table.

==================== ====== ====== ===============================================================
Port                 Width  Dir    Description
==================== ====== ====== ===============================================================
``code_cluster_i``   3      in     Cluster whose pins load on the edge that ends the cycle
``code_payload_i``   32     in     Codes that load, the present codes when nothing changes
==================== ====== ====== ===============================================================

Both ports are registered on the edge of the load, and the copy is written from this buffer in the
next cycle. An APB read takes the contents of the register in its setup phase as follows:

* A word that is in the buffer, which is the cluster loaded on the edge before the setup phase, is
  taken from the buffer and is returned with the setup-phase read data.
* Any other word written since reset is read from the file in the setup phase and goes out through
  the late read path in the access phase.
* A word not yet written since reset reads the boot codes (four times ``CFG.boot_core_vcode``),
  which are also the reset state of the pins. A written flag per word in reset flops tells.

A read never falls on the word that the buffer writes, so the file is not read in a cycle in which
the same word is written. A read in the first cycle out of reset returns the boot codes, and a read
set up in the cycle of a load returns the codes from before that load, as the pins show them.
