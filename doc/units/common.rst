Common building blocks
======================

The blocks in ``rtl/common/`` are shared by every unit of the receiver. They
are small, fully pipelined and parameterized, and each one takes a new input
in every cycle. ``rtl/common.f`` lists them after the shared package, and
``rtl/macro_models.f`` lists the simulation models of the SRAM macros that
the RAM wrappers instantiate. Every block with control state has a
synchronous active-low reset ``i_rst_n``. Data registers are not reset.

RAM wrappers
------------

Both wrappers keep arrays of up to 4,096 bits (``DEPTH * WIDTH``) in flops.
Larger arrays are tiled out of ASAP7 macros by depth and width. Unused
columns of the last tile are tied to zero and unused rows are never
addressed. Read data arrives one cycle after the read. The flop arrays and
the macro models hold it until the next read, but a unit that needs the
word later should keep its own copy, because the macros do not promise
that.

.. list-table:: Macro choice
   :header-rows: 1

   * - Wrapper
     - Array shape
     - Macro
   * - ``ane_ram_sp``
     - ``DEPTH`` above 256
     - ``fakeram7_2048x39``
   * - ``ane_ram_sp``
     - ``DEPTH`` up to 256, ``WIDTH`` below 128
     - ``fakeram7_256x32``
   * - ``ane_ram_sp``
     - ``DEPTH`` up to 256, ``WIDTH`` of 128 or more
     - ``fakeram7_256x256``
   * - ``ane_ram_1r1w``
     - any
     - ``fakeregfile_128x64``, write mask tied high

For example the ingress buffer's 2048 x 192 array is one row of five
``fakeram7_2048x39``, and a 128 x 384 FIFO is six ``fakeregfile_128x64``.
The macro models in ``rtl/macro_models/`` have the macros' own module and
pin names. The one-port model writes without changing ``rd_out``. The 1R1W
model returns the old word when a read meets a write on the same address,
and so does the flop version of ``ane_ram_1r1w``.

.. list-table:: ``ane_ram_sp #(DEPTH, WIDTH)``
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``i_clk``
     - 1
     - clock
   * - ``i_en``
     - 1
     - access enable
   * - ``i_we``
     - 1
     - write when ``i_en`` is set, else read
   * - ``i_addr``
     - ``$clog2(DEPTH)``
     - word address, below ``DEPTH``
   * - ``i_wdata``
     - ``WIDTH``
     - write data
   * - ``o_rdata``
     - ``WIDTH``
     - read data, one cycle after the read

.. list-table:: ``ane_ram_1r1w #(DEPTH, WIDTH)``
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``i_clk``
     - 1
     - clock
   * - ``i_wr_en``, ``i_wr_addr``, ``i_wr_data``
     - 1, ``$clog2(DEPTH)``, ``WIDTH``
     - write port
   * - ``i_rd_en``, ``i_rd_addr``
     - 1, ``$clog2(DEPTH)``
     - read port
   * - ``o_rd_data``
     - ``WIDTH``
     - read data, one cycle after the read, old data on a shared address

FIFO
----

``ane_fifo #(WIDTH, DEPTH)`` is a first-word fall-through FIFO with
valid/ready on both sides. ``o_ready`` is low only when ``o_level`` equals
``DEPTH``, and ``o_level`` counts every word accepted and not yet read.
Up to 4,096 bits the words sit in flops and ``o_data`` is a mux of the
head, so a word written into an empty FIFO is seen in the next cycle. A
larger FIFO keeps its words in ``ane_ram_1r1w`` and prefetches into a
two-entry output buffer. A word written while the RAM holds no words goes
straight to the output buffer, so a word written into an empty FIFO is
also seen in the next cycle.
Otherwise it passes through the RAM and appears at least two cycles after
it was written. Both versions move one word per cycle when both sides are
ready.

.. list-table:: ``ane_fifo`` ports
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``i_clk``, ``i_rst_n``
     - 1
     - clock, synchronous active-low reset
   * - ``i_valid``, ``o_ready``, ``i_data``
     - 1, 1, ``WIDTH``
     - write side
   * - ``o_valid``, ``i_ready``, ``o_data``
     - 1, 1, ``WIDTH``
     - read side, ``o_data`` is the head while ``o_valid`` is set
   * - ``o_level``
     - ``$clog2(DEPTH+1)``
     - words held

Complex multiplier
------------------

``ane_cmul #(A_W, B_W, OUT_W, SHIFT, CONJ_B = 0)`` computes ``a * b``, or
``a * conj(b)`` with ``CONJ_B`` set, as ``floor(p / 2^SHIFT + 1/2)``
(round half up) saturated to signed ``OUT_W`` bits. The four products are
registered in the first cycle and the sums are rounded and saturated in the
second, so the latency is 2 cycles. There is no valid. The caller delays
its own valid by two cycles.

.. list-table:: ``ane_cmul`` ports
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``i_clk``
     - 1
     - clock
   * - ``i_a_re``, ``i_a_im``
     - ``A_W`` signed
     - first operand
   * - ``i_b_re``, ``i_b_im``
     - ``B_W`` signed
     - second operand
   * - ``o_p_re``, ``o_p_im``
     - ``OUT_W`` signed
     - product, two cycles later

CORDICs
-------

Both CORDICs run one micro-rotation per pipeline stage with
``$clog2(ITER) + 2`` guard bits on x and y and four guard bits on the
angle. Angles are signed 16 bits with 2^16 to one turn. The first stage
folds the input by a quarter turn and the next ``ITER`` stages rotate. The
CORDIC gain, an 18-bit constant, is then removed as two registered partial
products of its low and high nine bits, and the last stage adds them and
rounds (the rotating CORDIC also saturates), so the latency is
``ITER + 3`` cycles (localparam ``LATENCY``). One product of the whole gain
in a single stage met the clock by less than 5 ps in synthesis. The
residual angle after ``ITER`` stages is at most ``atan(2^(1-ITER))``, so full
precision at a radius near 2^15 needs about 17 iterations.

``ane_cordic_vec #(IN_W, ITER)`` returns the magnitude ``|x + jy|`` as
unsigned ``IN_W + 1`` bits and the angle ``atan2(y, x)``. The angle of a
zero input is undefined.

``ane_cordic_rot #(W, ITER)`` returns ``(x + jy) * exp(j * 2 * pi * angle / 2^16)``
saturated to signed ``W`` bits.

.. list-table:: CORDIC ports
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``i_clk``, ``i_rst_n``
     - 1
     - clock, synchronous active-low reset
   * - ``i_valid``, ``o_valid``
     - 1
     - input and output valid, ``ITER + 3`` cycles apart
   * - ``i_x``, ``i_y``
     - ``IN_W`` or ``W`` signed
     - input vector
   * - ``i_angle``
     - 16 signed
     - rotation angle (``ane_cordic_rot`` only)
   * - ``o_mag``, ``o_angle``
     - ``IN_W + 1`` unsigned, 16 signed
     - magnitude and angle (``ane_cordic_vec``)
   * - ``o_x``, ``o_y``
     - ``W`` signed
     - rotated vector (``ane_cordic_rot``)

Reciprocal
----------

``ane_recip #(IN_W, OUT_W)`` returns ``1/x`` for an unsigned ``x`` as a
mantissa with its MSB set and a signed exponent, with
``1/x ~= o_man * 2^(o_exp - (OUT_W - 1))``. A leading-one detect normalizes
``x`` to ``f`` in [0.5, 1). A 128-entry table indexed by the seven bits
after the leading one gives a 9-bit seed, good to about 8 bits. Each
Newton-Raphson step ``r = r * (2 - f * r)`` takes two stages with one
multiply each, and we take one step for ``OUT_W`` up to 12 and two steps up
to 24. The steps carry ``OUT_W + 4`` fraction bits. The last stage rounds
to ``OUT_W`` bits and renormalizes, so a power of two comes out as
``2^(OUT_W-1)`` with the exponent raised by one. For ``x = 0``,
``o_zero`` is set, ``o_man`` is all ones and ``o_exp`` is 127.

.. list-table:: ``ane_recip`` latency (localparam ``LATENCY``)
   :header-rows: 1

   * - ``OUT_W``
     - Newton-Raphson steps
     - Latency in cycles
   * - 4 to 12
     - 1
     - 6
   * - 13 to 24
     - 2
     - 8

.. list-table:: ``ane_recip`` ports
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``i_clk``, ``i_rst_n``
     - 1
     - clock, synchronous active-low reset
   * - ``i_valid``, ``i_x``
     - 1, ``IN_W`` unsigned
     - input
   * - ``o_valid``
     - 1
     - ``LATENCY`` cycles after ``i_valid``
   * - ``o_man``
     - ``OUT_W``
     - normalized mantissa
   * - ``o_exp``
     - 8 signed
     - exponent
   * - ``o_zero``
     - 1
     - the input was zero

Delay line
----------

``ane_delay #(WIDTH, DELAY)`` is a chain of ``DELAY`` registers from
``i_d`` to ``o_q`` with no reset, and a wire for ``DELAY = 0``. It is meant
for data. A valid that must be low after reset needs a reset register
chain of its own.

Verification
------------

Each test runs in the simulator with ``make test-<name>`` from the
repository root, with the blocks that hold control state started from a
random register state. The arithmetic goldens come from ``gen.py``, written with
NumPy from the formulas above, and the bounds below are what the
testbench checks.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
     - Checks
   * - ``common_fifo``
     - FIFOs of 5 x 8 (flops), 200 x 40 (two tile rows) and 128 x 384 (six
       macros), 4,000 words each in phases of balanced, filling, draining
       and streaming traffic
     - every word against a queue model, ``o_level`` and ``o_ready`` in
       every cycle, one word per cycle while streaming
   * - ``common_ram``
     - ``ane_ram_sp`` at 64 x 32, 4096 x 96, 3000 x 50, 200 x 24,
       256 x 200 and 2048 x 192, ``ane_ram_1r1w`` at 32 x 64 and 300 x 100
     - every read against a behavioral array, reads that meet a write on
       the same address
   * - ``common_math``
     - ``ane_cmul`` 16 x 16 to 16 bits at ``SHIFT`` 15 with and without
       conjugation, CORDICs at 16 bits and ``ITER`` 14, ``ane_recip`` at
       32 to 16 and 20 to 12 bits, 3,000 vectors each with full-scale
       corners and inputs valid in 70 % of cycles
     - ``ane_cmul`` bit exact, magnitude within 1.5 LSB, angle within
       2 LSB where the radius is at least 1024, rotation within
       1.5 LSB plus ``radius * 2^(1-ITER)``, reciprocal mantissa within
       1 LSB of the exact value at the exponent chosen

.. list-table:: Results
   :header-rows: 1

   * - Target
     - Result
   * - ``make test-common_fifo``
     - PASS
   * - ``make test-common_ram``
     - PASS
   * - ``make test-common_math``
     - PASS
   * - the three testbenches under Verilator 5.052
     - PASS

Every module is clean under ``verilator --lint-only -Wall`` and slang with
``-Weverything``, apart from the unused parameters and functions of the
packages. The waivers are inline. They cover the low bits that the
rounding shifts drop in ``ane_cmul`` and ``ane_recip``, and the columns of
the last macro tile beyond ``WIDTH`` in the RAM wrappers.

Synthesis at the ASAP7 slow corner (RVT libraries, 2778 ps clock) meets
timing by the layout estimate for each block below.

.. list-table::
   :header-rows: 1

   * - Block
     - Parameters
     - Cells
   * - ``ane_cmul``
     - 16 x 16 to 16 bits
     - 2,119
   * - ``ane_recip``
     - 32 to 16 bits
     - 3,052
   * - ``ane_cordic_vec``
     - 16 bits, 14 iterations
     - 3,483
   * - ``ane_cordic_rot``
     - 16 bits, 14 iterations
     - 3,920
   * - ``ane_fifo``
     - 128 x 384, six macros
     - 2,487
