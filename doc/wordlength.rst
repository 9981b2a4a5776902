Wordlength study
================

The widths of the main path in ``ib_pkg`` hold, and so do the ranges of the
adaptive core (section Ranges of the adaptive core). We checked the main path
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
   * - Weight mantissa m
     - ``WGT_M_W``
     - 14
     - 11
     - 3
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
chain reaches 72.4 dB reconstruction and 8.83 dB SINR, a loss of 0.10 dB.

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
     - 72.4, 0.10
     - 72.0, 0.09
     - 70.9, 0.11
     - 68.8, 0.12
     - 64.4, 0.11
     - 58.6, 0.12
   * - v
     - 72.4, 0.10
     - 72.2, 0.12
     - 72.4, 0.14
     - 72.6, 0.11
     - 71.9, 0.12
     - 70.1, 0.15
   * - FFT
     - 72.4, 0.10
     - 66.7, 0.26
     - 60.7, 0.73
     - 54.7, 2.19
     - 49.1, 5.49
     - 42.8, 10.5
   * - Twiddles
     - 72.4, 0.10
     - 71.7, 0.10
     - 68.6, 0.13
     - 68.1, 0.10
     - 64.5, 0.09
     - 60.6, 0.10
   * - c
     - 72.4, 0.10
     - 72.4, 0.11
     - 72.4, 0.11
     - 72.4, 0.13
     - 72.4, 0.10
     - 72.4, 0.55
   * - X'
     - 72.4, 0.10
     - 67.6, 0.11
     - 66.4, 0.11
     - 62.9, 0.33
     - 58.4, 0.74
     - 52.8, 2.31
   * - Z
     - 72.4, 0.10
     - 67.6, 0.17
     - 66.4, 0.39
     - 62.9, 1.19
     - 58.4, 3.27
     - 52.8, 6.58
   * - Inverse FFT
     - 72.4, 0.10
     - 67.4, 0.26
     - 65.7, 0.60
     - 61.8, 1.55
     - 56.9, 3.98
     - 51.4, 7.48

The column headings give the width of a 20-bit block and of a 16-bit block in
that column. The v block passes down to 14 bits (66.7 dB, 0.30 dB). The twiddles
fail at 10 bits and c at 11 bits.

Weight mantissa
---------------

The weights keep their exponent rule when the mantissa is narrowed. Each
weight of the scene takes the smallest EXP that holds both parts, with
``WGT_BIAS = 17``, so every bit removed costs one significant bit of every
weight. The unity weight of the reconstruction target is exact at every width.

.. list-table::
   :header-rows: 1

   * - Mantissa width
     - Reconstruction (dB)
     - SINR loss (dB)
   * - 14
     - 72.4
     - 0.10
   * - 13
     - 72.4
     - 0.13
   * - 12
     - 72.4
     - 0.17
   * - 11
     - 72.4
     - 0.40
   * - 10
     - 72.4
     - 1.06
   * - 9
     - 72.4
     - 2.97
   * - 8
     - 72.4
     - 6.44

The mantissa passes down to 11 bits on this scene. The scenes of the adaptive
core need all 14 bits (section Ranges of the adaptive core).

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
     - 0.10
   * - 18
     - 71.7
     - 0.13
   * - 17
     - 70.7
     - 0.16
   * - 16
     - 68.0
     - 0.33
   * - 15
     - 63.5
     - 0.94
   * - 14
     - 57.9
     - 1.59
   * - 13
     - 52.4
     - 3.86

The SINR target sets the limit, because the output of the beamforming scene is
small once the interferers are nulled. We chose 19 bits, three above the
narrowest passing width, because the 15 banks of one pair address then take 570
bits and fill nine 64-bit macro columns.

Combination
-----------

The errors of the blocks add, so every block at its narrowest passing width
fails (56.7 dB, 1.36 dB loss). One bit above that everywhere passes (61.5 dB,
0.45 dB), and two bits above gives 66.8 dB and 0.17 dB. The specified widths
are at least one bit above the narrowest everywhere.

With every other block four bits wider than specified, the forward FFT alone
limits the reconstruction to 73.2 dB. The SINR loss at the specified widths
comes mostly from the forward FFT, the inverse FFT and the synthesis partial
sums, in that order.

Note that the forward FFT and the inverse FFT have one bit of margin, so any
later increase of the required INR should first widen the two FFTs.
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
scene. Over the scenes that the requirements name, u (stored and in the
working copy), the loading and forward solve stream, v and the weights need
more range than that, and the package gives them the widths below. We
measured the largest value of every word that can clip over those scenes,
checked the package widths on every scene, and then narrowed each word alone
to find its margin.

.. list-table:: Words of the adaptive core
   :header-rows: 1

   * - Word
     - Name in ib_pkg
     - Integer.fraction
     - Range
   * - Stored and working copy u
     - ``SGR_U_W``, ``SGR_U_FRAC``
     - 9.20
     - +-256
   * - Training, loading and forward solve stream
     - ``SGR_X_W``
     - 9.18
     - +-256
   * - Backward solve v
     - ``SLV_V_W``, ``SLV_V_FRAC``
     - 7.20
     - +-64
   * - Weight word
     - ``WGT_M_W``, ``WGT_EXP_W``, ``WGT_BIAS``
     - 14-bit mantissa parts and a 4-bit EXP
     - +-2^(EXP-4), LSB 2^(EXP-17)

Integer bits count the sign, so 9 integer bits give +-256. The solver gives
each weight the smallest EXP that holds both rounded parts of v, so the
larger part keeps at least 13 significant bits once EXP is above 0, and a
weight below 1/16 keeps an LSB of 2^-17.

Scenes
~~~~~~

Every scene runs with EPS = 0x0010, the smallest value the register takes,
and S_FLOOR = 1. A larger EPS only adds loading, so the bound on the weights in
``doc/architecture.rst`` (Backward solve and normalization) only falls. The other words were not
measured at a larger EPS. The scenes with two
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
instead lie within twice the tolerance of the solver accuracy cases of
``test_slv.py`` of the float64 weights of the loaded stored state. That
tolerance is half the weight's own LSB for the final rounding plus half an LSB
of 2^-14 for the solves, so twice it stays within two LSB of 2^-14 for every
weight below 0.5. The scenes of an interferer near the look are judged on
``|w^H a|`` alone.

At the package widths every one of the 76 scenes passes:

.. list-table:: Package widths
   :header-rows: 1

   * - Group
     - Worst SINR loss (dB)
     - Worst residual difference (dB)
     - Worst ``|w^H a|`` (dB)
   * - N = 2
     - 0.00
     - 0.00
     - 0.030
   * - N = 4
     - 0.00
     - 0.01
     - 0.025
   * - N = 8
     - 0.01
     - 0.01
     - 0.028
   * - N = 16
     - 0.00
     - 0.01
     - 0.023
   * - All-zero bin
     - 0.00
     - 0.00
     - 0.018
   * - Full-scale jammer
     - 0.00
     - 0.01
     - 0.008
   * - Interferer near the look
     -
     -
     - 0.004
   * - Fewer rows than N
     -
     -
     - 0.001

Over all scenes the worst SINR loss is 0.009 dB and the worst residual
difference 0.011 dB. The weights of the scenes with fewer rows than N stay
within 0.97 of their tolerance, half of what the criterion allows.

Largest values
~~~~~~~~~~~~~~

The study wraps the saturation of the model, so it sees every value before it
could clip. The weights never saturate, so their largest part and exponent
are taken from the solver's output. The table gives the largest part in units
of 1, with every range open.

.. list-table:: Largest part with every range open
   :header-rows: 1

   * - Group
     - Training stream
     - Stored u
     - Working copy u
     - Loading stream
     - Forward stream
     - v
     - Weights (largest EXP)
   * - N = 2
     - 0.2
     - 60.0
     - 1.7
     - 0.4
     - 2.7
     - 21.6
     - 21.6 (9)
   * - N = 4
     - 1.0
     - 22.6
     - 3.0
     - 0.8
     - 4.8
     - 15.7
     - 15.7 (8)
   * - N = 8
     - 2.0
     - 72.9
     - 14.9
     - 4.0
     - 9.3
     - 16.8
     - 16.8 (9)
   * - N = 16
     - 0.2
     - 178.1
     - 24.2
     - 7.8
     - 24.9
     - 13.1
     - 13.1 (8)
   * - All-zero bin
     - 0.4
     - 60.2
     - 30.6
     - 7.7
     - 10.4
     - 16.0
     - 16.0 (8)
   * - Full-scale jammer
     - 0.1
     - 37.0
     - 20.3
     - 7.4
     - 15.5
     - 13.8
     - 13.8 (8)
   * - Interferer near the look
     - 0.1
     - 2.0
     - 1.2
     - 0.3
     - 0.2
     - 14.9
     - 14.9 (8)
   * - Fewer rows than N
     - 5.5
     - 278.2
     - 106.4
     - 37.4
     - 47.1
     - 1.2
     - 1.2 (5)

The v column includes the right-hand side y of the backward solve, which can
exceed the final v. Note the following:

- The stored u of a full-rank bin is a ratio of residuals near the noise
  level, so it grows with N and with the power of the interferers. It reached
  178 at N = 16, K = 64, LAMBDA = 0xF000, inside the +-256 of the package.
- The weights reach 21.6 and take EXP 9. With FC_FS = 0 the bins near DC see
  every direction close to broadside, so every interferer scene has bins with
  an interferer near the look, where the weights grow. EXP 10 and 11, which
  only v beyond +-32 needs, are not reached.
- The training stream stays below 6, far inside its +-256, because a trained
  row leaves the stream as a residual.
- In a bin with fewer rows than N the stored u holds ratios of single
  samples and is allowed to saturate. It passes +-256 in two of the 18 scenes
  (278 at N = 16 with 3 and with 15 rows), and both pass. The range of the
  stored u is therefore set by the full-rank scenes alone. The other words of
  these bins were measured with the stored u open, which is the harder case.

Integer and fraction bits
~~~~~~~~~~~~~~~~~~~~~~~~~

Each word was narrowed alone, first in its integer bits at the package
fraction and then in its fraction bits at the narrowest passing range plus
one bit, with every other word open. The stored u was set first, and the
other words were then swept with the stored u at 7 integer bits.

.. list-table:: Margins of the adaptive core
   :header-rows: 1

   * - Word
     - Package
     - Largest part
     - Narrowest integer
     - Narrowest fraction
   * - Stored u
     - 9.20
     - 178
     - 6
     - 10
   * - Working copy u
     - 9.20
     - 106
     - 7
     - 16
   * - Loading and forward solve stream
     - 9.18
     - 47
     - 7
     - 16
   * - v
     - 7.20
     - 21.6
     - 6
     - 19

The stored u passes at +-32, although 24 of the 58 full-rank scenes go beyond
it (up to 178 at N = 16). The clipped entries are few, and the targets still
hold. The package holds every stored u of the full-rank scenes, three bits
above the narrowest passing range, and the working copy shares its type
because it must hold the stored values it loads. The stream and the working
copy keep two integer bits of margin and v one.

The fractions narrow well below the package values on these scenes (the
stored u to 10 bits). The package keeps the fractions that the solver
accuracy cases of the previous section set. All four words at their narrowest
fraction together (u 7.10, working copy 8.16, stream 8.16, v 7.19) still pass
every scene.

The weight mantissa was narrowed with every other word at the package width.
It passes down to 14 bits, the package width. At 13 bits three scenes with
the interferers inside the look fail (N = 4 and N = 8 at K = 32), so the
mantissa has no spare bit on those scenes. At 14 bits their worst ``|w^H a|``
is 0.030 dB against the limit of 0.05 dB.

The u update near LAMBDA = 1
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A trained row changes u by about (1 - lambda) x'_i / x_j, and once that is
below half the LSB of 2^-20 the update rounds to zero unless the noise
dithers it. With a strong interferer x'_i / x_j is small, so at a high LAMBDA
u moves on fewer rows and can stop short after the scene changes. We
measured this on one bin with one interferer on a half-wavelength line,
broadside look and white noise, 0.2 rms per part in all. The interferer sits
at 40 degrees for five time constants 1 / (1 - lambda) of rows and then at 20
degrees for five more. The figure is the interference plus noise at the
output of the MVDR weights of the stored factor, over that of the float64
weighted factor of the same rows.

.. list-table:: Residual over float64 (dB) after the interferer moved
   :header-rows: 1

   * - N, INR
     - 0xFF00
     - 0xFFF0
     - 0xFFF5
     - 0xFFF8
     - 0xFFFC
     - 0xFFFD
     - 0xFFFE
     - 0xFFFF
   * - 2, 50 dB
     - 0.00
     - 0.02
     - 0.05
     - 0.15
     - 0.58
     - 1.02
     - 2.03
     - 4.48
   * - 4, 50 dB
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.03
     - 0.10
     - 0.42
     - 1.59
   * - 8, 50 dB
     - 0.00
     - 0.00
     - 0.00
     - 0.01
     - 0.21
     - 0.48
     - 1.04
     - 1.48
   * - 4, 30 dB
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00

The residual stays within the 1 dB target up to LAMBDA = 0xFFFC at N = 2
and 50 dB INR, which is the highest LAMBDA that holds in every case we ran,
and the first miss is 1.02 dB at 0xFFFD. At 0xFFF5 the update has not
stalled. u still changes on 68 % of the rows at N = 2 (on 80 % at N = 4), and
the residual is 0.05 dB above float64. The share of changing u entries falls
to 8 % at 0xFFFF. More elements and a weaker interferer dither the update
more, so they move the onset up, and at 30 dB INR no LAMBDA misses. These
figures come from one seed per case and one bin.

Reproducing the ranges
~~~~~~~~~~~~~~~~~~~~~~

``make study-range`` (``dv/model/study_range.py``) prints the figures and
largest values of every scene, from which the tables of this section are
drawn, then the sweeps and the verdict at the package widths. With
``--check-only`` it prints only the scenes and the verdict, and with
``--stall`` only the u update near LAMBDA = 1. The full run took 10 minutes
with two jobs (``--jobs 2``) on a shared 8-core host, and ``--stall`` about
4 minutes.
The three model tests of ``dv/model/test_range.py`` check an interferer near
the look, a bin with fewer rows than N and two interferers at N = 16 at the
package widths.

Reproducing
-----------

``dv/model/study.py`` prints every number above. It caches the float64
prototypes in its ``--cache`` folder, and the first run at K = 128 takes about
five minutes for the design.
