Wordlength study
================

The widths of the main path in ``ib_pkg`` hold, and the ranges of the adaptive
core do not (section Ranges of the adaptive core). We checked the main path
block by block against a float64 model of the same chain, in the way of Edman,
Part III, chapter 4: one block is narrowed while every other block stays at its
specified width, and the chain must still meet both targets. Every datapath word keeps its range of +-2 when it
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

Adaptive loop
-------------

We repeated the method of Edman, Part III, section 4.6 ("Minimum wordlength
design") over the whole adaptive loop: the training array and state store, the
loading, the two solves, the normalization and the scan. One block is narrowed
while every other block stays at its width in the package, and a narrowed word
keeps its range, so its LSB moves up:

- the row stream keeps +-32 and u keeps +-8 (``SGR_U_FRAC`` is the width less 4),
- d and the trace keep their renormalization target two bits below the top
  (``SGR_HEAD`` is the width less 2),
- v keeps +-8 (``SLV_V_FRAC`` is the width less 4),
- the PE float keeps its exponent and loses mantissa bits,
- the reciprocal, 1/s and q_j/s, s and the scan result 1/s are PE floats whose
  mantissa is cut to the given number of bits,
- the loading row element ``X_LOAD`` is a power of two in LSBs of 2^-18.

A width passes when all of these hold:

- output SINR within 0.5 dB of float64 MVDR weights of the same snapshots, in
  the beamforming scene of ``mvdr.Scene`` (look at 10 degrees with 0 dB SNR,
  interferers at 35 and -50 degrees with 50 dB INR, 184 rows a bin,
  LAMBDA = 0xFF00, EPS = 0x0010, S_FLOOR = 1);
- residual interference within 1 dB of the float64 weights in the same scene;
- ``|w^H a|`` within 0.05 dB in every bin;
- the two Capon peaks of the four-element scenario (``mvdr.thesis_scenario``,
  seeds 1 to 3, the source bin only) within one grid step (one degree) of the
  float64 spectrum;
- the solver accuracy cases of ``test_slv.py``, which must keep passing: the
  weights within one LSB of a float64 solve of the same stored factor and
  loading, for random factors and for bins with fewer rows than N.

The sweeps run the scene at K = 16 for N = 2, 4, 8 and 16 and the random
factors at EPS = 0x0010 only. The chosen widths were then checked on every mode
that the state store trains for N in {2, 4, 8, 16} and K from 16 to 128, with
all three EPS values of the accuracy cases.

.. list-table:: Widths of the adaptive loop
   :header-rows: 1

   * - Block
     - Name
     - Old
     - Narrowest passing
     - Chosen
     - Reason for more than two bits over the narrowest
   * - Row stream x, x' (training)
     - ``SGR_X_W``
     - 24
     - 18
     - 24
     - The same stream carries the loading rows and the forward solve.
   * - Loading and forward solve stream
     - ``SGR_X_W``
     - 24
     - 24
     - 24
     -
   * - u
     - ``SGR_U_W``, ``SGR_U_FRAC``
     - 24, 20
     - 22, 18
     - 24, 20
     -
   * - d and trace
     - ``SGR_D_W``, ``SGR_HEAD``
     - 40, 38
     - 37, 35
     - 38, 36
     -
   * - PE float mantissa
     - ``PF_M_W``
     - 24
     - 17
     - 18
     -
   * - Stored q exponent
     - ``PF_E_W``
     - 10
     - 7
     - 8
     -
   * - Internal PE float exponent
     - ``PFX_W``
     - 12
     - 8 (seen)
     - 12
     - No bound was derived, and the scenes do not reach absorbed weights
       near 2^PF_W_INF or the exponent limits of e_k.
   * - Reciprocal, correct bits
     - ``ib_sgr_rcp``
     - 24
     - 22
     - 18, exact
     -
   * - Loading row element
     - ``X_LOAD_LOG``
     - 20
     - 15
     - 16
     -
   * - Backward solve v
     - ``SLV_V_W``, ``SLV_V_FRAC``
     - 24, 20
     - 23, 19
     - 24, 20
     -
   * - 1/s and q_j/s
     - PE float
     - 24
     - 17
     - 18
     - Formed by the PE float multiplier and reciprocal, so the word follows
       the mantissa.
   * - s of the forward solve
     - PE float
     - 24
     - 17
     - 18
     - Formed by the PE float adder, as above.
   * - Scan result 1/s
     - PE float
     - 24
     - 6 or less
     - 18
     - Formed by the reciprocal, as above, and written out as binary32.

The four targets alone allow far narrower words. With only them as the
measure, the stream passes down to 18 bits, u to 17, d to 25, the mantissa to
11, the reciprocal to 9 correct bits, v to 18, 1/s and q_j/s to 9 and s to 11,
and the loading row element and the solve stream pass at the lowest widths we
tried (2^6 and 14 bits). The final rounding of the weights to Q2.14 costs more
than any of these blocks. The solver accuracy cases set every limit in the
table, and they are the tests that carry the corner case of fewer training rows
than N.

Notes on the blocks:

- A loading row n carries ``X_LOAD`` times row n of U^-1 after its pivot. In
  a bin with fewer rows than N these entries grow past the +-8 of u, because
  the trained u entries are ratios of a few samples. Over 352 bins with 1 to
  N-1 random Gaussian rows at N = 8 and 16 the largest was 13.5, so the old
  ``X_LOAD = 2^20`` (8 below the top of the stream) saturated the stream, and
  with three rows at N = 8 the weights missed the float64 solve by 6,372 LSB.
  At 2^16 the stream has room for rows of U^-1 up to 128, and 2^15 is the
  least that keeps the weights within one LSB.
- d must resolve the loaded pivots of a bin with fewer rows than N. They sit
  near EPS T / N, 15 bits below the trace at EPS = 0x0010 and N = 8. The
  renormalization keeps T within 8 bits of the target, so at d = 37 they keep
  12 to 20 bits.
- At the chosen 38 bits of d, an 18-bit mantissa and an 8-bit exponent, the
  stored d and q word of the state store is 64 bits, one macro column. The
  state store takes 96 macros (one 128 x 64 macro for d and five for u in
  each of the 16 PEs), where the 70-bit word of a 24-bit mantissa took 112.
- The reciprocal unit keeps its two Newton steps at the narrower mantissa.
  Its internal widths are the narrowest that give the exact quotient over
  all 2^17 mantissas (``rcp_exhaustive``).
- The stored q exponent runs from 1 - PF_M_W - SGR_D_W to 1 - PF_M_W, so -55
  to -17 at the chosen widths, which 7 bits hold.

At the chosen widths every mode passes:

.. list-table:: Check of the chosen widths (``make study-loop``)
   :header-rows: 1

   * - N
     - K
     - SINR loss (dB)
     - Residual difference (dB)
     - Largest ``|w^H a|`` (dB)
   * - 2
     - 16 to 128
     - 0.000
     - 0.000
     - 0.0008
   * - 4
     - 16 to 128
     - 0.002
     - 0.002
     - 0.0010
   * - 8
     - 16, 32, 64, 128
     - 0.064, 0.038, 0.002, 0.054
     - 0.184, 0.078, 0.005, 0.152
     - 0.0015
   * - 16
     - 16, 32, 64
     - -0.007, 0.084, 0.051
     - 0.017, 0.175, 0.140
     - 0.0015

The Capon peaks of seeds 1 to 3 fall on the float64 peaks in every run, and
the solver accuracy cases stay within 0.79 LSB.

``make study-loop`` (``dv/model/study_loop.py``) prints the sweeps, the
narrowest widths and the check, and ``--check-only`` runs only the check. The
narrowest widths above combine two runs: the four targets were swept with d at
40 bits and ``X_LOAD = 2^16``, and the solver accuracy cases (with all three
EPS values) at the package widths of this section. The check table is one run
of ``make study-loop`` with ``--check-only`` at the package widths, with the
18-bit mantissa. The sweeps were run while the package still had 24 bits.

Ranges of the adaptive core
---------------------------

The adaptive loop above keeps the range of every word and was set on one
scene. Over the scenes that the requirements name, four words of the adaptive
core need more range: u (stored and in the working copy), the loading and
forward solve stream, v and the weights. We measured the largest value of
every word that can clip over those scenes, and then set the integer bits and
the fraction bits of each word separately, with every other word open.

Scenes
~~~~~~

Every scene runs with EPS = 0x0010 and S_FLOOR = 1. The scenes with two
interferers (the first four groups) use a line array with one sample of delay
between elements (``tau_n = n sin theta``), FC_FS = 0 and unit calibration.
Their look direction lies within 30 degrees of broadside and carries one tone
on every bin centre at 0 dB SNR. Each interferer is one tone per bin at a
random offset within the bin, with 50 dB INR, and the two lie on opposite
sides of the look. Every bin trains on 96 frames after the filter bank has
settled.

.. list-table:: Scenes of ``make study-range``
   :header-rows: 1

   * - Group
     - Modes (N, K)
     - Variants
     - Count
   * - Interferers apart
     - Every mode the state store trains, N in {2, 4, 8, 16}, K from 16 to 128
     - 35 to 60 degrees from the look, LAMBDA 0xF000 and 0xFF00
     - 30
   * - Interferers near and inside
     - K = 32, N in {2, 4, 8, 16}
     - 8 to 15 degrees and 1 to 3 degrees from the look, both LAMBDA values
     - 16
   * - All-zero bin
     - (16, 16), (4, 64)
     - Bin 5 is zero on every element, LAMBDA 0xFF00
     - 2
   * - Full-scale jammer
     - (16, 32), (8, 64), (2, 128)
     - The interferers start after 48 frames at 0.25 rms per part in all, so
       the exponent of every bin moves up, both LAMBDA values
     - 6
   * - Interferer near the look
     - (2, 16)
     - Tones of 0.2 in bins 1, 2, 14 and 15 arriving 0.15 samples apart at
       broadside, noise 56 dB down, LAMBDA 0xF000, 60 frames from reset, four
       seeds
     - 4
   * - Fewer rows than N
     - (8, 16) with 1, 3 and 7 rows, (10, 16) with 5, (15, 16) with 3, (16, 16)
       with 3, 9, 12 and 15
     - Noise rising from 0.05 to 0.6 rms across the elements, random
       calibration, two beams steered to random angles of a half-sample line,
       two seeds
     - 18

A scene passes when its output SINR is within 0.5 dB of float64 MVDR weights
of the same snapshots with the same forgetting and loading, its residual
interference within 1 dB of theirs, and ``|w^H a|`` within 0.05 dB in every
bin. The scenes with fewer rows than N have no SINR figure. Their weights must
instead lie within two LSB of Q2.14 of the float64 weights of the loaded stored
state (one LSB for the final rounding and one more, because one bin reaches
1.05 LSB once the stored u is no longer clipped at +-8). The scenes of an
interferer near the look are judged on ``|w^H a|`` alone.

At the package widths 62 of the 76 scenes fail:

.. list-table:: Package widths
   :header-rows: 1

   * - Group
     - Failing
     - Worst SINR loss (dB)
     - Worst residual difference (dB)
     - Worst ``|w^H a|`` (dB)
   * - N = 2
     - 10 of 12
     - 0.7
     - 1.4
     - 32.2
   * - N = 4
     - 12 of 12
     - 8.4
     - 11.1
     - 77.3
   * - N = 8
     - 12 of 12
     - 11.9
     - 15.6
     - 22.3
   * - N = 16
     - 10 of 10
     - 17.6
     - 21.5
     - 20.8
   * - All-zero bin
     - 2 of 2
     - 20.8
     - 23.8
     - 21.9
   * - Full-scale jammer
     - 6 of 6
     - 15.2
     - 16.4
     - 24.1
   * - Interferer near the look
     - 4 of 4
     -
     -
     - 84.3
   * - Fewer rows than N
     - 6 of 18
     -
     -
     - 2.6

The six failing scenes with fewer rows than N miss the float64 weights by up
to 7,899 LSB. With every range open and the package LSBs every scene passes,
with at most 0.005 dB of SINR loss, residual difference or ``|w^H a|``.

Largest values
~~~~~~~~~~~~~~

The study wraps the saturation of the model, so it sees every value before it
could clip. The table gives the largest part in units of 1 (so +-8 is the
range of u today), with every range open.

.. list-table:: Largest part with every range open
   :header-rows: 1

   * - Group
     - Training stream
     - Stored u
     - Working copy u
     - Loading stream
     - Forward stream
     - v and weights
   * - N = 2
     - 0.2
     - 60.0
     - 1.7
     - 0.4
     - 2.7
     - 21.6
   * - N = 4
     - 1.0
     - 22.6
     - 3.0
     - 0.8
     - 4.8
     - 15.7
   * - N = 8
     - 2.0
     - 72.9
     - 14.9
     - 4.0
     - 9.3
     - 16.8
   * - N = 16
     - 0.2
     - 178.1
     - 24.2
     - 7.8
     - 24.9
     - 13.1
   * - All-zero bin
     - 0.4
     - 60.2
     - 30.6
     - 7.7
     - 10.4
     - 16.0
   * - Full-scale jammer
     - 0.1
     - 37.0
     - 20.3
     - 7.4
     - 15.5
     - 13.8
   * - Interferer near the look
     - 0.1
     - 2.0
     - 1.2
     - 0.3
     - 0.2
     - 14.9
   * - Fewer rows than N
     - 5.5
     - 278.2
     - 106.4
     - 37.4
     - 47.1
     - 1.2

Note the following:

- The stored u of a full-rank bin is a ratio of residuals near the noise
  level, so it grows with N and with the power of the interferers. It reached
  178 at N = 16, K = 64, LAMBDA = 0xF000.
- The weights reach 22, far beyond the +-2 of Q2.14. With FC_FS = 0 the
  bins near DC see every direction close to broadside, so every interferer
  scene has bins with an interferer near the look, where the weights grow.
- The training stream stays below 6, far inside its +-32, because a trained
  row leaves the stream as a residual.
- In a bin with fewer rows than N the stored u holds ratios of single
  samples and is allowed to saturate, as before. Its range is therefore set
  by the full-rank scenes alone. The other words of these bins were measured
  with the stored u open, which is the harder case.

Integer and fraction bits
~~~~~~~~~~~~~~~~~~~~~~~~~

Each word was narrowed alone, first in its integer bits at the package
fraction and then in its fraction bits at the narrowest passing range plus
one bit, with every other word open. The stored u was set first, and the
other words were then swept with the stored u at 7 integer bits. Integer bits
count the sign, so 4 integer bits give +-8.

.. list-table:: Ranges and LSBs of the adaptive core
   :header-rows: 1

   * - Word
     - Name in ib_pkg
     - Package (integer.fraction)
     - Largest part
     - Narrowest integer
     - Narrowest fraction
     - Proposed
   * - Stored u
     - ``SGR_U_W``, ``SGR_U_FRAC``
     - 4.20
     - 178
     - 6
     - 10
     - 8.20
   * - Working copy u
     - ``SGR_U_W``, ``SGR_U_FRAC``
     - 4.20
     - 106
     - 7
     - 15
     - 8.20
   * - Loading and forward solve stream
     - ``SGR_X_W``
     - 6.18
     - 47
     - 7
     - 15
     - 8.18
   * - v
     - ``SLV_V_W``, ``SLV_V_FRAC``
     - 4.20
     - 21.6
     - 6
     - 19
     - 7.20
   * - Weights
     - ``WGT_W``
     - 2.14
     - 21.6
     - 6
     - 13
     - 7.14

The stored u passes at +-32, although 24 of the 58 full-rank scenes go beyond
it (up to 178 at N = 16). The clipped entries are few, and the targets still
hold. The proposal keeps one type for the stored u and the working copy, two
bits above the narrowest stored range and one above the working copy, because
the working copy must hold the stored values it loads. At 9.20 the stored u
would hold every value seen, at no cost in macros.

The fractions narrow well below the package values on these scenes (the
stored u to 10 bits). We keep the package fractions, which the solver accuracy
cases of the previous section set. All words at their narrowest fraction together fail eight of the
scenes with fewer rows than N. One bit more on every fraction (u 7.11, working
copy 8.16, stream 8.16, v 7.20, weights 7.14) passes every scene.

At the proposed widths (u 8.20, stream 8.18, v 7.20, weights 7.14) every
scene passes, with at most 0.003 dB of SINR loss, 0.003 dB of residual
difference and 0.004 dB on ``|w^H a|``. The few-row weights stay within 1.05
LSB of float64.

Cost in the RTL and at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

None of these widths has been changed in the RTL. The cost of the proposal is:

.. list-table::
   :header-rows: 1

   * - Item
     - Today
     - Proposed
     - Cost
   * - PE stream multiplier (x times u, and conj(u) times v in the backward
       solve)
     - 24 x 24 bits, as eight 24 x 12 partial products per PE
     - 27 x 28 bits (the x operand carries v)
     - About 30 % more multiplier area in each of the 16 PEs. The product
       split of ``ib_sgr_pe_stream`` assumes ``SGR_U_W = SGR_X_W`` and must
       be reworked.
   * - PE u update (kx times x', and u + du)
     - kx times a 24-bit x', 24-bit u adder and clamp
     - 26-bit x', 28-bit u adder and clamp
     - About 8 % more product area and a wider adder in each PE
   * - Stream queues and z words of the working copy
     - 48 bits an element
     - 54 bits in the queues, which carry v, and 52 bits for z
     - The queue flops grow by an eighth. The z words stay within one 64-bit
       macro column.
   * - State store u word (``ib_u_t``)
     - 48 bits in a 64-bit column, 80 macros for u
     - 56 bits
     - None. The word fits the same column, so the 96 macros of ``ib_tst``
       stay.
   * - Working copy u word
     - 48 bits
     - 56 bits
     - None beyond the wider word in the same macros
   * - State table and state dump
     - u sign-extended into a 32-bit word
     - The same, 28 bits sign-extended
     - None. Software must accept u up to +-128.
   * - Weight store (``ib_wst``)
     - 32-bit ``ib_wgt_t``, two to a 64-bit column, 32 macros
     - 42-bit ``ib_wgt_t``, one to a column
     - 64 macros instead of 32
   * - Beam weighting multipliers (32 MACs of three real products)
     - 16 x 20 and 17 x 20 bits
     - 21 x 20 and 22 x 20 bits
     - About 30 % more multiplier area in ``ib_bwe``
   * - Host weight table (TBL_DATA)
     - I in 15:0, Q in 31:16
     - Does not fit
     - A new format is needed (below)
   * - Weight dump
     - 32 bits a weight
     - Does not fit
     - A new format is needed (below)

Weight format at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~

Weights of 7.14 do not fit a 32-bit host word. We considered two formats:

- Two words per weight, I and Q each in its own 32-bit word. The table port
  takes two accesses per weight, and the weight dump doubles to K N M / 2
  beats. The weight store doubles and the beam weighting multipliers widen
  as in the table above.
- One exponent e per beam and bin, with the weights held as 16-bit
  mantissas in Q2.14 and scaled by 2^e. The beam weighting keeps its
  multipliers and rounds the sum by ``14 - e`` bits instead of 14. The
  weight store keeps its 32 macros and adds 3 bits per beam and bin (1,024
  entries a bank, 6,144 bits in flops or one small macro). The solver must
  know the largest part of a beam and bin before it rounds, so it holds the N
  values of v until the last is formed. The host writes and reads the
  exponents through a new table of TBL_SEL, and the weight dump appends one
  byte per beam and bin (K M / 16 beats).

We modelled the second format with the exponent chosen per beam and bin as
the smallest that holds every part, and the other words as proposed. The
mantissa passes every scene down to 15 bits. At 16 bits the worst figures are
0.004 dB of SINR loss, 0.006 dB of residual difference and 0.011 dB on
``|w^H a|``. The largest weight seen (21.6) takes e = 4, and 3 bits of e
cover the +-64 of the proposed range.

We recommend the shared exponent. It keeps the host and dump weight words,
the weight store macros and the 32 beam weighting multipliers as they are,
and the exponent costs a table of 3 bits per beam and bin.

A review of this proposal found the faults R16 to R29 of
``doc/design_review.rst``, among them the exponent read rate of the engine,
the PREPARE copy, the weight dump and EPS values below 0x0010. They must be
fixed in the proposal before it is built.

``make study-range`` (``dv/model/study_range.py``) prints the figures and
largest values of every scene, from which the tables of this section are
drawn, then the sweeps and the check of the proposal. With ``--check-only`` it
prints only the scenes and the check. The full run took 22 minutes with three
jobs on a shared 8-core host, and the check alone about 2 minutes. The three
model tests of ``dv/model/test_range.py`` reproduce the reported failures at
the package widths.

Reproducing
-----------

``dv/model/study.py`` prints every number above. It caches the float64
prototypes in its ``--cache`` folder, and the first run at K = 128 takes about
five minutes for the design.
