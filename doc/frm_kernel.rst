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

Kernel mapping
--------------

The core kernel is not written yet. We plan to map the filter onto the FMA
slot as follows.

The input samples are kept in a circular buffer read by two circular
streams with step L. A ``vldc`` gives lane i the element at ``(p + i*L) mod
B``, so one pass computes the outputs n, n+L, ..., n+31L. For one pass:

- Stream 0 starts at the middle tap, ``p = n - 106*L``, and steps +L.
- Stream 1 starts one tap older, ``p = n - 107*L``, and steps -L (configured
  as ``B - L``).
- ``firseed`` multiplies the first stream 0 vector by the middle coefficient.
- 106 ``fir`` ops follow. Each takes the next vector from each stream and the
  pair coefficient from a scalar register. The pairs walk outward from the
  middle.
- ``accrd16`` with shift 16 reads out the 32 outputs. They are L apart, so
  they are written back with a strided store.

L passes with n, n+1, ..., n+L-1 produce 32 L consecutive outputs. The
buffer must hold at least (213 + 31) L = 2196 elements plus the samples that
arrive during a block. Every pass rewrites the stream pointers, and the
stream is busy while the lane offsets are recomputed, so decode will hold the
first ``vldc`` of each pass.

F uses the same sequence with step 1 (35 ``fir`` ops after the seed and
readout shift 18). Its buffer needs at least 102 elements plus the arriving
samples.
