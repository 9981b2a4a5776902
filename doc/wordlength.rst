Wordlength study
================

The widths in ``ib_pkg`` hold. We checked them block by block against a float64
model of the same chain, in the way of Edman, Part III, chapter 4: one block is
narrowed while every other block stays at its specified width, and the chain
must still meet both targets. Every datapath word keeps its range of +-2 when it
is narrowed, so each bit removed moves the LSB up by one.

.. list-table:: Chosen widths
   :header-rows: 1

   * - Block
     - Name in ib_pkg
     - Width
     - Narrowest passing
     - Margin (bits)
   * - Prototypes h and g
     - ``COEF_W``
     - 16
     - 12
     - 4
   * - Polyphase output v
     - ``DP_W``
     - 20
     - 14
     - 6
   * - Forward FFT stages and X
     - ``DP_W``
     - 20
     - 19
     - 1
   * - Twiddles
     - ``TW_W``
     - 16
     - 11
     - 5
   * - Calibration coefficient c
     - ``CAL_W``
     - 16
     - 12
     - 4
   * - Calibrated X'
     - ``DP_W``
     - 20
     - 17
     - 3
   * - Weights w
     - ``WGT_W``
     - 16
     - 15
     - 1
   * - Beam output Z
     - ``DP_W``
     - 20
     - 18
     - 2
   * - Inverse FFT stages and z
     - ``DP_W``
     - 20
     - 19
     - 1

Targets
-------

- Reconstruction: with unity calibration and a weight of one on one element,
  the output must match the input to 60 dB. The input is complex white noise at
  0.2 rms in each part (-14 dBFS), 40 frames at K = 128, and the first 16 frames
  of output are left out of the measure.
- Beamforming: the output SINR of the bit-exact chain with quantized weights
  must be within 0.5 dB of the float64 chain with float64 weights. The scene has
  eight elements at half a wavelength and K = 64, a desired signal at 10 degrees
  with 0 dB SNR per element, and two wideband interferers at 35 and -50 degrees
  with 50 dB INR each. The band covers 25 % of the carrier, so the steering
  vector changes across bins. The elements carry gain errors up to 10 % and phase
  errors up to 20 degrees, which the calibration table removes. MVDR weights are
  computed per bin in float64 from the interference-plus-noise covariance of the
  calibrated sub-bands. The total input is 0.2 rms in each part.

The float64 chain reaches 8.92 dB SINR. At the specified widths the bit-exact
chain reaches 72.7 dB reconstruction and 8.78 dB SINR, a loss of 0.14 dB.

Results per block
-----------------

Each cell gives the reconstruction in dB and the SINR loss in dB.

.. list-table::
   :header-rows: 1

   * - Block
     - 20 / 16
     - 19 / 15
     - 18 / 14
     - 17 / 13
     - 16 / 12
     - 15 / 11
   * - h and g
     - 72.7, 0.14
     - 72.3, 0.15
     - 71.1, 0.14
     - 69.0, 0.15
     - 64.4, 0.14
     - 58.6, 0.17
   * - v
     - 72.7, 0.14
     - 72.5, 0.13
     - 72.6, 0.14
     - 72.7, 0.13
     - 72.0, 0.14
     - 70.1, 0.20
   * - FFT
     - 72.7, 0.14
     - 66.8, 0.30
     - 60.8, 0.77
     - 54.7, 2.22
     - 49.1, 5.52
     - 42.8, 10.5
   * - Twiddles
     - 72.7, 0.14
     - 71.8, 0.14
     - 68.9, 0.15
     - 68.2, 0.13
     - 64.5, 0.15
     - 60.6, 0.14
   * - c
     - 72.7, 0.14
     - 72.7, 0.14
     - 72.7, 0.13
     - 72.7, 0.15
     - 72.7, 0.14
     - 72.7, 0.57
   * - X'
     - 72.7, 0.14
     - 67.6, 0.14
     - 66.4, 0.14
     - 63.0, 0.35
     - 58.4, 0.77
     - 52.8, 2.32
   * - w
     - 72.7, 0.14
     - 72.7, 0.23
     - 72.7, 0.62
     - 72.7, 1.85
     - 72.7, 4.15
     - 72.7, 8.63
   * - Z
     - 72.7, 0.14
     - 67.6, 0.19
     - 66.4, 0.42
     - 63.0, 1.17
     - 58.4, 3.33
     - 52.8, 6.63
   * - Inverse FFT
     - 72.7, 0.14
     - 67.5, 0.30
     - 65.8, 0.58
     - 61.8, 1.55
     - 56.9, 4.02
     - 51.4, 7.48

The column headings give the width of a 20-bit block and of a 16-bit block in
that column. The v block passes down to 14 bits (66.7 dB, 0.31 dB). The twiddles
fail at 10 bits and c at 11 bits.

Combination
-----------

The errors of the blocks add, so every block at its narrowest passing width
fails (56.8 dB, 0.93 dB loss). One bit above that everywhere passes (61.8 dB,
0.32 dB), and two bits above gives 67.1 dB and 0.10 dB. The specified widths
are at least one bit above the narrowest everywhere.

With every other block four bits wider than specified, the forward FFT alone
limits the reconstruction to 73.2 dB. The SINR loss at the specified widths
comes mostly from the forward FFT, the weights and the inverse FFT, in that
order.

Note that the forward FFT, the inverse FFT and the weights have one bit of
margin. The adaptive core must therefore not be given less than 16-bit weights,
and any later increase of the required INR should first widen the two FFTs.
The polyphase output has six bits of slack but shares the ``DP_W`` bus, so we
keep it at 20.

Prototypes
----------

The prototypes in ``dv/tests/cases/proto_k<K>.txt`` are written by
``dv/model/proto.py``. One tight-frame prototype of length 8K is designed per K
by least squares on the reconstruction condition and the stopband from 1/K
cycles per sample. The analysis table h holds it divided by a scale and the
synthesis table g holds it multiplied by the same scale, so that g peaks at
0.97. The two tables therefore differ in every coefficient.

.. list-table:: Prototypes in Q1.15
   :header-rows: 1

   * - K
     - Stopband of h (dB)
     - Stopband of g (dB)
     - Condition error (dB)
     - Reconstruction (dB)
   * - 16
     - -80.0
     - -80.6
     - -90.3
     - 78.8
   * - 32
     - -78.5
     - -78.8
     - -88.8
     - 77.7
   * - 64
     - -76.5
     - -75.9
     - -91.5
     - 75.2
   * - 128
     - -74.0
     - -73.9
     - -90.1
     - 72.7

The stopband is the largest response beyond 1/K relative to DC, so a bin two or
more bins away from a tone sees it at least 74 dB down. The condition error is
the largest deviation of ``sum_m g[i + mD] h[i + mD + lK]`` from its ideal value
over i and l. The reconstruction column is the bit-exact measure of the targets
above at each K.

With these prototypes the output sample y[n] reconstructs x[n] of the same
index. It leaves once frame ``n div D + 15`` has been synthesized, so it follows
its input by at least 15D samples.

FFT error
---------

The self-tests hold the bit-exact FFT to these bounds against NumPy, in LSBs of
2^-18, for complex white noise at 0.5 rms in each part on the forward FFT and
0.5/K on the inverse FFT:

.. list-table::
   :header-rows: 1

   * - Direction
     - Largest error
     - RMS error
   * - Forward
     - 5
     - 1.5
   * - Inverse
     - 1.6 sqrt(K)
     - 0.4 sqrt(K)

Reproducing
-----------

``dv/model/study.py`` prints every number above. It caches the float64
prototypes in its ``--cache`` folder, and the first run at K = 128 takes about
five minutes for the design.
