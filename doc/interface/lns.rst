LNS arithmetic unit
-------------------

The LNS unit (``chb_lns_unit``) is one pipeline shared by the power sequencer and the limit
controller through a fixed-priority arbiter. It accepts one request in every cycle in which
``req_valid_i`` is high, never stalls, and answers in request order. A request valid in cycle k
gives ``rsp_valid_o`` high in cycle k + L with its result on ``rsp_o``, where L = 5. Clients must
rely only on the bound of 8 cycles and on the order. The unit holds no state other than its
pipeline, so requests never interact. A reset clears every stage, and a request in flight when reset
is asserted returns no response.

Words use the LNS format of the data formats section. Operands carry Q5.10 logs, and operand A of
an extended request carries a Q5.16 log. The zero flag of an operand overrides its sign and log.
A zero result is always returned as zero = 1, sign = 0, log = 0 and ``res_ext`` = 0.

Ports
~~~~~

The ports of the unit are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 18 8 54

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
     - ``chb_lns_req_t``
     - in
     - Request
   * - ``rsp_valid_o``
     - 1
     - out
     - Response valid
   * - ``rsp_o``
     - ``chb_lns_rsp_t``
     - out
     - Response. Its fields hold no meaning while ``rsp_valid_o`` is low.

The request and response fields are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``req.src``
     - 1
     - Arbiter port, copied to ``rsp.src``
   * - ``req.tag``
     - 7
     - Client tag, copied to ``rsp.tag``
   * - ``req.op``
     - 3
     - Operation: MUL (0), DIV (1), ADD (2), SUB (3), SCALE (4). Codes 5 to 7 are reserved and
       return a zero result with no flag.
   * - ``req.ext``
     - 1
     - Extended fraction for MUL, ADD and SUB. Ignored by DIV and SCALE.
   * - ``req.a``, ``req.b``
     - 17 each
     - Operands A and B (LNS words)
   * - ``req.a_ext``
     - 6
     - Six further fraction bits of the log of A, used only when the extended fraction applies
   * - ``req.coef``
     - 8
     - SCALE coefficient, signed
   * - ``req.shift``
     - 4
     - SCALE right shift, 0 to 15
   * - ``rsp.res``
     - 17
     - Result (LNS word)
   * - ``rsp.res_ext``
     - 6
     - Six further fraction bits of the result log when the extended fraction applies, else 0
   * - ``rsp.overflow``
     - 1
     - The result saturated to the largest magnitude
   * - ``rsp.underflow``
     - 1
     - The result was flushed to zero because its log fell below -16

Multiply and divide
~~~~~~~~~~~~~~~~~~~

MUL returns the sign a.sign XOR b.sign and the log La + Lb. With the extended fraction, La is the
Q5.16 value {a.log, a_ext} and the sum is exact in Q5.16. A zero operand gives a zero result.

DIV returns the sign a.sign XOR b.sign and the log La - Lb. A zero dividend gives a zero result,
also for 0 / 0. A zero divisor with a non-zero dividend gives log = ``LNS_LOG_MAX``, the sign of
A and overflow.

Scale
~~~~~

SCALE raises A to the power coef / 2^shift. The result log is the product La x coef (La in units
of 2^-10) shifted right by ``shift`` and rounded to nearest with ties toward plus infinity, that
is floor((La x coef + 2^(shift-1)) / 2^shift) for a shift above 0. The sign of A is ignored and
the result sign is 0, so a negative A is taken as its magnitude. A zero A gives a zero result.
The same operation serves the gain k and the terms bT and cV on raw codes placed in the log field.

Addition and subtraction
~~~~~~~~~~~~~~~~~~~~~~~~

ADD forms A + B and SUB forms A - B, where SUB is ADD with the sign of B inverted (call that sign
sB). The logs are compared in Q5.16 units, with La extended by ``a_ext`` when the extended fraction
applies and Lb always extended by zeros. The larger operand X is A when La >= Lb and B otherwise,
and r = -\|La - Lb\| <= 0. The operation is an effective addition when a.sign equals sB and an
effective subtraction otherwise. The result takes the sign of X and the log LX + sb(r) or
LX + db(r), where sb(r) = log2(1 + 2^r) and db(r) = log2(1 - 2^r).

The result log is rounded to nearest at 2^-10, or at 2^-16 with the extended fraction, with ties
toward plus infinity. The function value is approximated as described below, so the result is
within 1 ulp of the exact value and most results are correctly rounded (section on results).

The special cases of ADD and SUB are checked in the order of the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Result
   * - A and B both zero
     - Zero
   * - A zero
     - B with sign sB and ``res_ext`` = 0
   * - B zero
     - A, with ``res_ext`` = ``a_ext`` when the extended fraction applies
   * - Effective subtraction with La = Lb (in Q5.16 units)
     - Exact zero, no flag
   * - r <= -11806/1024 (essential zero)
     - X exactly, with its own ``a_ext`` when X is A and the extended fraction applies

The function sb is evaluated over -11806/1024 < r <= 0 and db over -11806/1024 < r <= -0.5 by
linear interpolation between stored nodes, on the full Q5.16 value of r. The node step doubles as
the second derivative falls, and every region has its own even and odd banks so that both ends of
a segment are read in one cycle. The slope is the difference of the two nodes, so no slope table
is stored. Node values carry 13 fraction bits (three guard bits) and are lowered by half the chord
sag of their segment to centre the error. The regions are listed in the following table, with m =
-r.

.. list-table::
   :header-rows: 1
   :widths: 14 22 18 16 30

   * - Function
     - Range of m
     - Node step
     - Nodes
     - Use
   * - sb
     - 0 to 2
     - 1/16
     - 33
     - Effective addition and sb(z)
   * - sb
     - 2 to 4
     - 1/8
     - 17
     -
   * - sb
     - 4 to 8
     - 1/4
     - 17
     -
   * - sb
     - 8 to 11806/1024
     - 1/2
     - 9
     -
   * - db
     - 0.5 to 1
     - 1/128
     - 65
     - Effective subtraction, m >= 0.5
   * - db
     - 1 to 2
     - 1/32
     - 33
     -
   * - db
     - 2 to 4
     - 1/16
     - 33
     -
   * - db
     - 4 to 8
     - 1/4
     - 17
     -
   * - db
     - 8 to 11806/1024
     - 1/2
     - 9
     -

For effective subtraction with -0.5 < r < 0 the unit uses the co-transformation of "LNS
Subtraction Using Novel Cotransformation and/or Interpolation" (Vouzis, Collange and Arnold,
section Cotransformations), so no interpolation is done near the singularity. The high part r1 is
r rounded toward zero to a multiple of 1/32, and the low part r2 = r - r1 lies in (-1/32, 0]. Two
direct tables hold db(r1) for r1 = -1/32 to -15/32 (15 entries) and db(r2) for r2 = -1/1024 to
-31/1024 (31 entries). Then db(r) = db(r1) + sb(z) with z = r1 + db(r2) - db(r1) <= 0, and sb(z)
comes from the same interpolator as sb(r). When r2 = 0 the function value is db(r1), and when
r1 = 0 it is db(r2).

With the extended fraction, an effective subtraction with -0.5 < r < 0 first replaces r by r
rounded toward zero to a multiple of 2^-10, or by -2^-10 when that rounding gives zero, because
the r2 table has a step of 2^-10. The result is then LX + db of that r. Extended subtraction of
nearly equal operands is therefore only as fine as a Q5.10 subtraction, and clients that need the
difference of close values must not rely on ``res_ext``.

Saturation
~~~~~~~~~~

Every operation forms an exact or rounded result log, and one saturation rule then applies. A log
above ``LNS_LOG_MAX`` (16383/1024) gives log = ``LNS_LOG_MAX`` with overflow set, and
``res_ext`` = 63 when the extended fraction applies. A log below ``LNS_LOG_MIN`` (-16) gives a
zero result with underflow set. The flags are never set together. A zero operand sets no flag,
except a zero divisor with a non-zero dividend.

Pipeline
~~~~~~~~

The unit has five stages, each holding at most one carry-propagate adder or one small
multiplier on any path. The stages are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - Operand differences (a - b or a + b, and b - a), special cases, SCALE Booth term pairs
   * - 2
     - Co-transformation tables and z, SCALE product
   * - 3
     - Region decode, node read, slope, near node added to the larger operand, SCALE shift
   * - 4
     - Slope times offset
   * - 5
     - Final sum with one rounding, saturation and flags

Results
~~~~~~~

The accuracy of sb and db was measured through ADD and SUB with one operand swept over every Q5.10
value of r from 0 to -12800/1024, past the essential-zero point, against a float64 reference. A
result is correctly rounded when it equals the float64 value rounded to nearest. The extended
fraction was measured in the same way on every eleventh Q5.16 value of r over the same range, and
its errors are given in units of 2^-16. The results of ``make bench-lns`` are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 26 14 16 16 16 12

   * - Function
     - Inputs
     - Max error
     - Mean error
     - Correctly rounded
     - Misses
   * - sb (Q5.10)
     - 12,801
     - 0.621 ulp
     - 0.262 ulp
     - 96.77%
     - 414
   * - db (Q5.10)
     - 12,800
     - 0.680 ulp
     - 0.262 ulp
     - 96.88%
     - 400
   * - sb (Q5.16)
     - 74,473
     - 11.9 x 2^-16
     - 2.11 x 2^-16
     -
     -
   * - db (Q5.16)
     - 74,473
     - 13.8 x 2^-16
     - 2.20 x 2^-16
     -
     -

The targets are 1 ulp and 85% for every Q5.10 result. An extended result of ADD or SUB is within
16 units of 2^-16 (a quarter of a Q5.10 ulp) of the exact value defined above. MUL, DIV and
SCALE results are exact before saturation. The node and direct tables hold 3,600 bits,
as counted from the RTL arrays by ``rtl/gen/table_bits.py``.
