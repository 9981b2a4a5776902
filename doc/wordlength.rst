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
   * - Synthesis partial sums s
     - ``PSUM_W`` (``ib_sfb_engine``)
     - 19
     - 16
     - 3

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
chain reaches 72.4 dB reconstruction and 8.77 dB SINR, a loss of 0.16 dB.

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
     - 72.4, 0.16
     - 72.0, 0.16
     - 70.9, 0.17
     - 68.8, 0.17
     - 64.4, 0.16
     - 58.6, 0.18
   * - v
     - 72.4, 0.16
     - 72.2, 0.16
     - 72.4, 0.17
     - 72.6, 0.16
     - 71.9, 0.16
     - 70.1, 0.19
   * - FFT
     - 72.4, 0.16
     - 66.7, 0.30
     - 60.7, 0.76
     - 54.7, 2.21
     - 49.1, 5.51
     - 42.8, 10.5
   * - Twiddles
     - 72.4, 0.16
     - 71.7, 0.16
     - 68.6, 0.15
     - 68.1, 0.15
     - 64.5, 0.18
     - 60.6, 0.16
   * - c
     - 72.4, 0.16
     - 72.4, 0.14
     - 72.4, 0.15
     - 72.4, 0.18
     - 72.4, 0.13
     - 72.4, 0.58
   * - X'
     - 72.4, 0.16
     - 67.6, 0.16
     - 66.4, 0.15
     - 62.9, 0.36
     - 58.4, 0.79
     - 52.8, 2.31
   * - w
     - 72.4, 0.16
     - 72.4, 0.24
     - 72.4, 0.62
     - 72.4, 1.86
     - 72.4, 4.16
     - 72.4, 8.64
   * - Z
     - 72.4, 0.16
     - 67.6, 0.21
     - 66.4, 0.43
     - 62.9, 1.19
     - 58.4, 3.33
     - 52.8, 6.63
   * - Inverse FFT
     - 72.4, 0.16
     - 67.4, 0.32
     - 65.7, 0.58
     - 61.8, 1.54
     - 56.9, 4.03
     - 51.4, 7.48

The column headings give the width of a 20-bit block and of a 16-bit block in
that column. The v block passes down to 14 bits (66.7 dB, 0.32 dB). The twiddles
fail at 10 bits and c at 11 bits.

Synthesis partial sums
----------------------

The synthesis bank rounds each product half up to the LSB of the partial sum
before adding it, and saturates the sum after every frame. The sum keeps the
range +-2 of the other datapath words, so its width sets the LSB (2^-17 at 19
bits).

.. list-table::
   :header-rows: 1

   * - Width
     - Reconstruction (dB)
     - SINR loss (dB)
   * - 19
     - 72.4
     - 0.16
   * - 18
     - 71.7
     - 0.19
   * - 17
     - 70.7
     - 0.20
   * - 16
     - 68.0
     - 0.38
   * - 15
     - 63.5
     - 0.91
   * - 14
     - 57.9
     - 1.72
   * - 13
     - 52.4
     - 3.90

The SINR target sets the limit, because the output of the beamforming scene is
small once the interferers are nulled. We chose 19 bits, three above the
narrowest passing width, because the 15 banks of one pair address then take 570
bits and fill nine 64-bit macro columns.

Combination
-----------

The errors of the blocks add, so every block at its narrowest passing width
fails (56.7 dB, 1.14 dB loss). One bit above that everywhere passes (61.5 dB,
0.39 dB), and two bits above gives 66.8 dB and 0.12 dB. The specified widths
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
     - 77.8
   * - 32
     - -78.5
     - -78.8
     - -88.8
     - 76.3
   * - 64
     - -76.5
     - -75.9
     - -91.5
     - 74.7
   * - 128
     - -74.0
     - -73.9
     - -90.1
     - 72.4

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

Training array
--------------

We repeated the method of Edman, Part III, chapter 4 (up to section 4.6,
"Minimum wordlength design") on the SGR array and the state store. The rows
are the calibrated sub-band snapshots X' that the bit-exact front end of
``fixed.py`` makes for the beamforming scene above (eight elements, K = 64),
over 216 frames of which the first 16 are left out. Every bin trains on its 200
rows with LAMBDA = 0xFF00. One block is narrowed while the others stay at their
specified widths, and every narrowed word keeps its range, so the LSB moves up:

- the stream x and x' keeps +-32,
- u keeps +-8 (``SGR_U_FRAC`` is the width less 4),
- d and the trace keep their renormalization target two bits below the top
  (``SGR_HEAD`` is the width less 2),
- the PE float keeps its exponent and loses mantissa bits.

The figure of merit is the SINR loss of MVDR weights solved in float64 from the
trained factor (D, U and e read from the model state) against float64 MVDR
weights from the same snapshots and the same lambda (``weighted_factor``). The
SINR is measured on float64 sub-band parts of the desired signal and of the
interference plus noise, summed over bins and frames. The target is again
0.5 dB. We also give the factor error ``|U^H D U 2^e - conj(Phi)| / |Phi|``
(Frobenius norm), as the median over the 64 bins.

.. list-table:: Chosen widths of the training array
   :header-rows: 1

   * - Block
     - Name in ib_pkg
     - Width
     - Narrowest passing
     - Margin (bits)
   * - Stream x, x'
     - ``SGR_X_W``
     - 24
     - 20
     - 4
   * - u
     - ``SGR_U_W``, ``SGR_U_FRAC``
     - 24, 20
     - 16, 12
     - 8
   * - d and trace
     - ``SGR_D_W``, ``SGR_HEAD``
     - 40, 38
     - 26, 24
     - 14
   * - PE float mantissa
     - ``PF_M_W``
     - 24
     - 6 or less
     - 18 or more

The float64 weights reach 7.16 dB SINR, and the specified widths lose 0.04 dB
with a median factor error of 1.2e-5.

Each cell below gives the SINR loss in dB and the median factor error. The
column heading is the number of bits removed from the specified width.

.. list-table::
   :header-rows: 1

   * - Block
     - 0
     - 2
     - 4
     - 6
     - 8
     - 10
     - 12
     - 14
     - 16
     - 18
   * - x
     - 0.04, 1.2e-5
     - 0.02, 6.7e-5
     - -0.14, 2.6e-4
     - 2.06, 1.0e-3
     -
     -
     -
     -
     -
     -
   * - u
     - 0.04, 1.2e-5
     - 0.04, 2.3e-5
     - 0.04, 7.9e-5
     - 0.07, 3.1e-4
     - 0.48, 1.2e-3
     - 3.56, 4.6e-3
     -
     -
     -
     -
   * - d
     - 0.04, 1.2e-5
     - 0.04, 1.2e-5
     - 0.04, 1.2e-5
     - 0.04, 1.2e-5
     - 0.04, 1.2e-5
     - 0.05, 1.2e-5
     - 0.15, 1.3e-5
     - 0.26, 2.6e-5
     - 13.0, 2.6e-5
     - 23.6, 9.0e-5
   * - Mantissa
     - 0.04, 1.2e-5
     - 0.04, 1.2e-5
     - 0.04, 1.2e-5
     - 0.04, 1.3e-5
     - 0.03, 1.7e-5
     - 0.04, 4.9e-5
     - 0.04, 1.8e-4
     - 0.03, 6.5e-4
     - 0.02, 2.3e-3
     - -0.01, 8.9e-3

The odd widths fill in the edges. The stream fails at 19 bits (0.50 dB) and
u passes at 17 bits (0.15 dB) but fails at 15 (1.56 dB). A negative loss means
the fixed-point weights happened to do better than float64 on this one scene.

The stream is the tightest block. A sub-band noise sample of this scene is
about 15 LSB of 2^-18 beside interferers 50 dB above it, and after the first
visits the stream carries only that residual. d holds down to 26 bits and then
breaks off (13 dB at 24 bits). The mantissa does not fail at any width we
tried, although its factor error grows about fourfold per two bits below 16 bits, so
the SINR of this scene is not the measure that limits it.

With every block at its narrowest passing width the loss is 0.57 dB, which
fails. One bit above that everywhere gives 0.13 dB and two bits 0.18 dB. The
specified widths are at least four bits above the narrowest everywhere.

Note that the scene does not reach the saturation limits. The ranges of the
stream (+-32) and of u (+-8) are set by the rules of the SGR update, not by
this study. The median factor error hides eleven bins whose first rows set a u
entry beyond +-8 (a ratio ``x_i / x_j`` of two samples), where the factor error
after 200 rows is still up to 3.6e-3 at every width. That start-up error decays
as lambda^t and costs no measurable SINR here.

``make study-sgr`` (``dv/model/study_sgr.py``) prints every number of this
section in about five minutes.

Reproducing
-----------

``dv/model/study.py`` prints every number above. It caches the float64
prototypes in its ``--cache`` folder, and the first run at K = 128 takes about
five minutes for the design.
