FRM low-pass filter for IMU samples
===================================

Filter design
-------------

The IMU samples are low-pass filtered by a narrow-band frequency-response
masking (FRM) filter. A periodic model filter G(z^L) is cascaded with a
masking filter F(z). The target is Design Spec 6 of "Implementation of
Narrow-Band Frequency-Response Masking for Efficient Narrow Transition Band FIR
Filters on FPGAs" (Section V, Table II) with a period L of 9:

.. list-table::
   :header-rows: 1

   * - parameter
     - value
   * - passband edge
     - 0.045 pi
   * - stopband edge
     - 0.05 pi
   * - passband ripple
     - 0.001
   * - stopband ripple
     - 0.0001
   * - period L
     - 9

G has its edges at 9 times the overall edges (0.405 pi and 0.45 pi). F passes
up to 0.045 pi and stops from 2 pi/9 - 0.05 pi (about 0.172 pi), which removes
the images of G.

We split the ripples between the two filters as follows:

- The passband deviations add in the cascade, so each filter is allowed
  0.00049.
- In the overall stopband one filter is always in its own stopband while the
  other stays below 1 plus its passband ripple, so each filter is allowed
  0.99e-4.

Both filters are linear phase with odd length, so each has a middle tap.
``design_frm.py`` finds the shortest length at which a floating-point remez
design meets the budgets, then quantizes each longer odd length in turn and
keeps the first one that still meets them. Quantization fixes the
coefficients one at a time from the outer taps inward. For each it tries the
two neighbouring integers and re-optimizes the free coefficients by a minimax
linear program after each choice. We use this because in our trials plain
rounding of the remez taps left the stopband of G well above its budget.

The lengths are the smallest this procedure finds. A better integer
optimizer could find shorter ones.

.. list-table::
   :header-rows: 1

   * - filter
     - taps
     - multiplies per output
     - coefficients
     - readout shift
   * - model G
     - 213
     - 107
     - int16 with 16 fraction bits
     - 16
   * - masking F
     - 71
     - 36
     - int16 with 18 fraction bits
     - 18

The table is generated into ``dv/tests/cases/frm_coeffs.txt``. Its lines are
the period, then for each filter a line with the name, tap count and readout
shift followed by one tap per line.

Number format and rounding
--------------------------

Samples are int16. The coefficients are int16 scaled by 2^16 (G) and 2^18 (F)
instead of Q1.15. G peaks at 0.426 and F at 0.105, so the extra fraction
bits fit, and they lower the quantization floor by 6 dB for G and 18 dB for F.
With Q1.15 for both filters the search stops without a model filter. Its best
stopband over lengths 189 to 269 is 1.45e-4 against the budget of 0.99e-4
(``make -C dv/frm q15-study``). The readout shift of ``accrd16`` can be
anything from 0 to 31, so the scaling costs nothing in the core.

Each output is computed as follows:

- The middle tap's product seeds the accumulator.
- For every symmetric pair, the two samples are added to a 17-bit value and
  multiplied by the shared coefficient. The product is added to a 40-bit
  two's complement accumulator that wraps.
- Readout adds 2^(shift-1), shifts right arithmetically by the filter's
  shift and saturates to int16 (round half up).

G reads its samples L apart. F runs on the int16 outputs of G with the same
arithmetic and a spacing of 1. ``frm_model.py`` is the bit-exact model of
this sequence.

The accumulator cannot wrap with these tables. The largest magnitude is the
full-scale input times the sum of absolute taps, which stays below 3 % of
2^39 for both filters. The sum of absolute taps of G is 2.36, so its int16
output can saturate for inputs above about 13,860 whose signs follow the
taps.

Measured results
----------------

``make frm-check`` runs ``check_frm.py`` on the committed table. It computes
the cascade response from the quantized taps on a 2^19-point FFT plus the
two band edges.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - limit
   * - passband deviation up to 0.045 pi
     - 8.80e-4
     - 1e-3
   * - stopband peak from 0.05 pi
     - 9.58e-5 (-80.4 dB)
     - 1e-4

The same target also checks the model:

- Each stage is compared bit for bit with a direct convolution of the
  zero-stuffed taps and the same readout. The input is full-scale noise
  followed by a stretch that forces saturation.
- The cascade is compared with a floating-point filter using the same taps.
  The amplitude keeps both stages out of saturation. The peak error must stay
  within 0.5 LSB times the sum of absolute F taps plus 0.5 LSB (1.17 LSB), and
  the rms error within 20 % of the value predicted from the two roundings
  (0.30 LSB).

``make -C dv/frm check`` also reruns the design and fails if the committed
table differs from the fresh one.

Kernel on the core
------------------

The kernel is a top-level test (``frm_kernel``) built with the bundle
encoding library. The IMU samples are moved by DMA from AXI memory into a
circular buffer in vector memory, one block of 288 samples at a time, and the
filtered samples leave by DMA in blocks of the same size. Both filters use
``firseed`` for the middle tap and ``fir`` for the symmetric pairs, G on
accumulator 0 and F on accumulator 1, and ``accrd16`` with the table's shift
reads them out.

.. list-table::
   :header-rows: 1

   * - parameter
     - value
   * - block
     - 288 samples (32 L), 576 bytes
   * - circular buffer length B
     - 2592 samples (9 blocks)
   * - blocks processed
     - 10, so the tenth block wraps to the start of the buffer
   * - outputs
     - 2880, all compared
   * - G output history kept for F
     - 96 samples

The buffer holds the 1908-sample span of G, the block being computed and the
block arriving by DMA. A block is processed as follows:

- Wait for the block's input DMA on channel 0 and push the next one, so the
  transfer overlaps the computation.
- Run 9 G passes of 32 outputs each into a linear G output buffer, which
  starts with the last 96 G outputs of the previous block.
- Run 9 F passes of 32 consecutive outputs each, with unit-stride loads of
  the G output buffer at offsets 0 to -70.
- Copy the last 96 G outputs to the start of the G output buffer and push the
  288 outputs to AXI on channel 1.

The coefficients are placed in scalar registers by ``lui`` with an extension
word, in the bundle before their ``fir``. The passes are unrolled, and each
filter's passes run in a zero-overhead loop. The buffers are cleared by DMA
before the first block, so the kernel starts from zero history like the
model.

G reads the buffer through two circular streams whose pointers are written at
the start of every pass. Stream 0 starts at the middle tap and steps by +L.
Stream 1 starts at the tap after it and steps by B - L, which is -L after the
wrap. B is a multiple of L, but the step of stream 1 (2583) does not divide
B. There are two variants of this addressing:

- ``frm_kernel`` uses ``vld.s``. A use returns the address of the pointer, so
  one vector holds 32 consecutive samples and a pass gives the outputs n to
  n+31. A vector that starts in the last 31 samples of the buffer reads past
  its end. The kernel therefore keeps a copy of the first 32 samples after the
  end of the buffer, which an extra 64-byte DMA descriptor writes whenever a
  block lands at the start.
- ``frm_kernel_gather`` uses ``vldc``, as first planned. Lane i reads the
  sample at (p + i*step) mod B, so a pass gives the outputs n, n+L, ...,
  n+31L and is stored with a stride of 18 bytes. The lanes of stream 1 descend
  by L because its step is B - L. ``vperm`` with an index vector of 31 down
  to 0 reverses them to line up with stream 0, and the pointer of stream 1
  starts 31 L later, at the sample of the last lane. The buffer needs no
  copy.

Every ``fir`` and ``firseed`` of both variants computes the same sums as
``frm_model.py``. The pairs are added in a different order, which cannot
change a result because the accumulator is exact and wraps modulo 2^40. The
G outputs reach F as int16 after the readout of G, as in the model, so the
model needed no change.

Kernel test
-----------

The test draws the input from the harness's random generator with the test
seed. The first 2592 samples are a slow sine of amplitude 6000 with uniform
noise of +-7000, and the last block is full-scale noise, which can saturate G.
It writes the samples to ``build/top/frm`` and runs ``frm_model.py`` on them,
then compares every output sample that the kernel's DMA wrote to AXI memory
with the model's. The run is also in lock-step with the reference model at
every architectural write, and the test checks that every ``dma.go`` and
``dma.wait`` of the kernel returned 0. A missing Python, NumPy or table fails
the test.

``make frm-kernel`` builds the top-level testbench and runs both variants
with seed 1. Cycles are counted at the top level, from the ``START`` write to
the done interrupt for the overall figure, and between the first bundles of
block 1 and block 9 for the steady figure.

.. list-table::
   :header-rows: 1

   * - variant
     - outputs
     - cycles
     - cycles per output, overall
     - cycles per output, blocks 1 to 8
   * - ``frm_kernel`` (``vld.s``)
     - 2880
     - 35,643
     - 12.38
     - 12.13
   * - ``frm_kernel_gather`` (``vldc``)
     - 2880
     - 189,544
     - 65.81
     - 65.58

A ``vld.s`` pass of G is 231 bundles and an F pass 87, so a block issues
about 2920 bundles, or 10.1 per output. In the other cycles nothing issues,
because of decode holds (among them the stream holds after the pointer writes)
and the cycle lost after each branch and loop set-up. We have not measured how
they divide. With ``vldc`` every G pass issues 213 scheduler ops, and the
scheduler serves one op at a time, so the gather variant is about five times
slower.

Only ``frm_kernel`` is part of ``make test``, where it takes about 9 s of
simulation under Verilator and 11 s under the second simulator.
``frm_kernel_gather`` takes about 30 s under Verilator, so it runs in ``make
frm-kernel`` only.
