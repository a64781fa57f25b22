Log and antilog converters
--------------------------

The log converter (``chb_log_conv``) turns a fixed-point activity or voltage into an LNS word for
the power sequencer. The antilog converter (``chb_alog_conv``) turns an LNS word back into fixed
point for the limit controller and telemetry. Each converter is one pipeline that accepts a
request in every cycle in which ``req_valid_i`` is high, never stalls and answers in request order
after a fixed latency. Both evaluate their function by linear interpolation between table nodes,
and neither holds state other than its pipeline.

Ports
~~~~~

The request and response types are ``chb_log_req_t`` and ``chb_log_rsp_t`` for the log converter
and ``chb_alog_req_t`` and ``chb_alog_rsp_t`` for the antilog converter. Both converters have the
ports listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 14 8 58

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
     - Synchronized active-low reset. Clears the valid bit of every stage.
   * - ``req_valid_i``
     - 1
     - in
     - Request valid. Every valid request is accepted in its cycle.
   * - ``req_i``
     - ``req_t``
     - in
     - Request
   * - ``rsp_valid_o``
     - 1
     - out
     - Response valid
   * - ``rsp_o``
     - ``rsp_t``
     - out
     - Response. Its fields hold no meaning while ``rsp_valid_o`` is low.

Latency
~~~~~~~

A request valid in cycle ``k`` gives ``rsp_valid_o`` high in cycle ``k + 2`` with its result on
``rsp_o``. Clients must rely only on the bound of 4 cycles and on the order. ``tag`` (and ``src`` in
the antilog converter) is returned unchanged with the result.

Log converter
~~~~~~~~~~~~~

The request carries a 24-bit unsigned ``value`` and a signed 6-bit ``exponent`` (-32 to 31), and the
input is ``value x 2^exponent``. For a non-zero value the ideal result code is

``Y = 1024 x (log2(value) + exponent)``

and the converter returns a code ``Q`` with ``|Q - Y| < 1``. ``Q`` is built from the position ``p``
of the leading one of ``value`` and a fraction ``F`` (0 to 1024) that approximates
``1024 x log2(value / 2^p)``, as ``Q = 1024 x (p + exponent) + F``. A power of two converts exactly.
The response fields are set as listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - Case
     - ``res.zero``
     - ``res.sign``
     - ``res.log_mag``
     - ``overflow``
     - ``underflow``
   * - ``value`` = 0
     - 1
     - 0
     - 0
     - 0
     - 0
   * - -16384 <= ``Q`` <= 16383
     - 0
     - 0
     - ``Q``
     - 0
     - 0
   * - ``Q`` > 16383
     - 0
     - 0
     - 16383
     - 1
     - 0
   * - ``Q`` < -16384
     - 1
     - 0
     - 0
     - 0
     - 1

Overflow and underflow are decided on ``Q``. An input with ``Y`` strictly between 16383 and 16384,
or strictly between -16385 and -16384, can therefore give either outcome.

Antilog converter
~~~~~~~~~~~~~~~~~

The request carries an LNS word ``value`` with log ``L`` (-16384 to 16383). The result ``res`` is a
48-bit unsigned fixed-point number with 16 fraction bits, so its ideal value in units of 2^-16 is

``X = 2^(L / 1024) x 2^16``.

Let ``I = floor(L / 1024)`` (-16 to 15). The ulp of a result is ``g = 2^max(I + 4, 0)`` in units of
2^-16, which is the weight of the last bit of a 13-bit significand or 2^-16, whichever is larger.
``res`` is a multiple of ``g`` with ``|res - X| < g``. When ``I >= -4`` the result is a 13-bit
significand (4096 to 8191) shifted left by ``I + 4``. Results stay below 2^32, so bits 47 to 32 of
``res`` are always 0. ``L`` that is a multiple of 1024 converts exactly.

``rsp.sign`` is a copy of ``value.sign`` in every case. A request with ``value.zero`` set gives
``res`` = 0.

Accuracy
~~~~~~~~

An error is counted in ulp of the result, and a result is correctly rounded when it equals the ideal
value rounded to the nearest multiple of the ulp. The log converter was run on all 2^24 values at
exponent -12 and on 3,072 random values plus range edges at every exponent. The antilog converter
was run on every log of both signs (65,536 results). Every miss is written to a list by the
testbench. The accuracy of both converters against NumPy float64, as measured by
``make bench-conv``, is listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 18 16

   * - Sweep
     - Max error (ulp)
     - Correctly rounded
     - Target
     - Misses
   * - Log, all 2^24 values
     - 0.661
     - 96.21%
     - < 1 ulp, >= 85%
     - 636,345
   * - Log, every exponent
     - 0.650
     - 96.21%
     - < 1 ulp, >= 85%
     - 3,060
   * - Antilog, all 32,768 logs, both signs
     - 0.771
     - 93.92%
     - < 1 ulp, >= 85%
     - 3,984

Tables
~~~~~~

Each converter interpolates the difference between its function and the straight line through
the ends of the interval, so the stored nodes stay small. Nodes are split into even and odd banks
so that both ends of a segment are read together. The tables are generated by
``rtl/gen/chb_gen_conv_tables.py`` and hold the bits listed in the following table, which counts
toward the limit of 8 kbit for all function tables of the block.

.. list-table::
   :header-rows: 1
   :widths: 30 18 18 34

   * - Table
     - Segments
     - Bits
     - Function
   * - ``chb_log_table``
     - 32
     - 330
     - log2(1 + m) - m, 33 nodes of 10 bits
   * - ``chb_alog_table``
     - 32
     - 396
     - 1 + f - 2^f, 33 nodes of 12 bits

Flops
~~~~~

Only the valid bits are reset. The flops of both converters are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Converter
     - Stage 1
     - Output
   * - Log
     - 49
     - 26
   * - Antilog
     - 46
     - 27
