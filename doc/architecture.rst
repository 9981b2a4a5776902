Architecture
============

Ibarra-MVDR is one synchronous block clocked near 480 MHz (2,083 ps on ASAP7).
The main path turns four AXI4-Stream lanes of element samples into sub-band
snapshots, weights them per bin and beam, and turns every beam back into a time
series on four output lanes. The adaptive core (training array, state store,
steering generator, solver and spectrum scan) fills the weight store later.
Every size is a run-time mode of one build.

The numerical core follows F. Edman, "Digital Hardware Aspects of Multiantenna
Algorithms", Lund University, 2006: Part II, chapter 2 for the triangular
recurrence and the array mapping, chapter 3 for squared Givens rotations and
Part III for the Capon spectrum and the block-by-block wordlength method.

Data path
---------

.. code-block:: text

   4 x AXIS in -> ib_ingress -> ib_afb -> ib_fft x4 -> ib_cal -> ib_ctn -> ib_bwe -> ib_sfb (8 beams) -> ib_egress -> 4 x AXIS out
                                                                              ^
                                                          APB -> ib_ctrl -> ib_wst

Only ingress has backpressure. From the analysis filter bank to the egress
FIFOs every unit takes a beat whenever one is offered, so no unit inside the
path may stall its source. Buffers that reorder data are sized for the worst
legal sequence of modes at full rate.

We use these symbols throughout: N elements, K bins (``K = 2^k_log2``), D =
K/2 hop and pairs per block, M beams, P snapshot period in clocks, S =
ceil(N/4) columns per snapshot.

Element n rides lane ``n mod 4`` in column (slot) ``n div 4``. Lane l carries
an element in column c when ``4c + l < N``. After ingress the four lanes move
in lockstep, so one controller drives four datapaths in every unit up to the
corner turn.

Arithmetic
----------

Every fixed-point step is defined on integers so that the reference model is
bit-exact. Complex products are formed exactly, ``(a + jb)(c + jd) = (ac - bd)
+ j(ad + bc)``, and rounding and saturation are applied to the real and
imaginary parts separately.

- ``rnd(x, s) = floor((x + 2^(s-1)) / 2^s)`` for ``s > 0`` and ``rnd(x, 0) =
  x``. This is round half up, an add and an arithmetic shift.
- ``sat(x, W)`` clamps x to ``[-2^(W-1), 2^(W-1) - 1]``.

.. list-table:: Formats
   :header-rows: 1

   * - Quantity
     - Width
     - Scale of one LSB
     - Range
   * - Ingress sample x
     - 16 + 16
     - 2^-15
     - +-1
   * - Prototype h and g
     - 16
     - 2^-15
     - +-1
   * - Polyphase output v, FFT data, calibrated X, beam output Z
     - 20 + 20
     - 2^-18
     - +-2
   * - Twiddle
     - 16 + 16
     - 2^-14
     - +-2
   * - Calibration c, weight w
     - 16 + 16
     - 2^-14
     - +-2
   * - Synthesis partial sum s
     - 19 + 19
     - 2^-17
     - +-2
   * - Egress sample y
     - 16 + 16
     - 2^-15
     - +-1

The widths are named in ``ib_pkg`` (``DP_W``, ``TW_W``, ``CAL_W``, ``WGT_W``)
together with the rounding shifts, and the partial sum width is ``PSUM_W`` of
``ib_sfb_engine``. The wordlength study sets them and records its margins in
``doc/wordlength.rst``.

Polyphase analysis
~~~~~~~~~~~~~~~~~~

Samples of one element are numbered from 0 at the start of the mode (after
lock, a mode change or a soft reset); samples before 0 are zero. Frame m
holds samples ``mD .. mD + D - 1`` and its window starts at ``n0(m) = mD + D -
8K``. For ``r = 0 .. K-1``::

   v_m[r] = sat(rnd(sum_{t=0..7} h[r + tK] * x[n0(m) + r + tK], 12), 20)

On even frames (m = 0, 2, ...) the halves are swapped, ``v'_m[r] = v_m[(r +
D) mod K]``, and on odd frames ``v'_m = v_m``. The swap makes bin k hold the
band around +k/K cycles per sample with a phase that does not alternate from
frame to frame. It costs nothing in hardware because the two halves travel as
the two members of a pair.

The block of element n for frame m is D beats, beat p carrying the pair
``(v'_m[p], v'_m[p + D])``, p = 0 .. D-1, on consecutive clocks.

FFT
~~~

The FFT is radix-2 decimation in frequency on an array ``a[0..K-1]`` loaded
with the block. Stage ``s = 0 .. k_log2 - 1`` has span ``h = K / 2^(s+1)``; for
each group start b (a multiple of 2h) and ``i = 0 .. h-1``, with ``x = a[b +
i]``, ``y = a[b + i + h]`` and twiddle ``W = tw[i * 2^s * 128 / K]``:

.. list-table::
   :header-rows: 1

   * - Direction
     - ``a[b + i]``
     - ``a[b + i + h]``
   * - Forward
     - ``sat(rnd(x + y, 1), 20)``
     - ``sat(rnd((x - y) * W, 15), 20)``
   * - Inverse
     - ``sat(x + y, 20)``
     - ``sat(rnd((x - y) * conj(W), 14), 20)``

The twiddle table holds ``tw[e] = (R(2^14 cos(2 pi e / 128)), R(-2^14 sin(2
pi e / 128)))`` for e = 0 .. 63, with R rounding to nearest and ties away from
zero. The result is ``X[k] = a[bitrev(k)]``, where bitrev reverses the
k_log2-bit index. In exact arithmetic the forward FFT gives ``(1/K) sum_r
v'[r] e^(-j 2 pi k r / K)`` and the inverse ``sum_k Z[k] e^(+j 2 pi k r / K)``,
so a forward and inverse pair returns the input.

The sums x + y and x - y and the complex product are exact; only the final
rnd and sat of each entry are applied.

The output block is D beats on consecutive clocks, beat p carrying ``(X[p],
X[p + D])``. Bins therefore travel as pairs (p, p + D) through calibration,
the corner turn, beam weighting and synthesis.

Calibration
~~~~~~~~~~~

``X'[n][k] = sat(rnd(X[n][k] * c[n][k], 14), 20)`` with c from the active
calibration bank of the frame's mode.

Beam weighting
~~~~~~~~~~~~~~

For each bin k and beam b < M::

   Z[b][k] = sat(rnd(sum_{n=0..N-1} conj(w[b][k][n]) * X'[n][k], 14), 20)

w comes from the bank that beam b's generation selects for the whole frame. A
beam that is not valid gives ``Z = 0``, and so do beams ``b >= M``.

Synthesis
~~~~~~~~~

For each beam, frame m of the mode is inverse transformed, ``z_m = IFFT(Z_m)``,
and its halves are swapped on even frames as in analysis, giving z'_m. The
output sample n of the mode is summed in a partial sum s, which starts at 0
and takes the frames m of F(n) in increasing order::

   s = sat(s + rnd(g[n - n0(m)] * z'_m[(n - n0(m)) mod K], 16), 19)
   y[n] = sat(rnd(s, 2), 16)

F(n) holds the frames m of the mode with ``0 <= n - n0(m) < 8K``, which are
``n div D`` to ``n div D + 15``. Frames that never arrive because the mode
ended contribute nothing. With unity weights the bank gives y[n] = x[n] when
``sum_m g[i + mD] h[i + mD + lK]`` is 1 for l = 0 and 0 otherwise. Sample n
leaves once frame n div D + 15 has been synthesized, so in time it follows its
input by at least 15D samples. The prototypes in ``dv/tests/cases`` are designed for that.

The synthesis bank puts out zero for beams b >= M whatever its input.

Sample n of a mode is complete once frame ``n div D + 15`` of the mode has been
synthesized, or the mode has ended (a frame of another generation arrives).
Each input sample therefore leaves in exactly one output sample per beam. A
soft reset or a disable discards samples in flight without output.

Unit notes
----------

These figures come from each unit's own test runs (``make test``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Storage
     - Latency and bounds
   * - Analysis filter bank
     - History per lane 16 x 256 x 64 bits (two samples a word); prototype
       2 x 16 x 64 x 16 bits; block queue of 40
     - A block starts 13 to 258 clocks after the column holding its last
       sample; the table port acks 3 clocks after a request.
   * - Calibration
     - 2 banks x 8 RAMs of 256 x 32 bits, one per lane and pair half
     - 5 clocks; the table port acks 3 clocks after a request.
   * - Synthesis filter bank
     - Per beam, an input ring of 128 pairs and two partial sum sets of 64 x
       570 bits. The output queue of 856 x 256 bits and the prototype of 2 x
       16 x 64 x 16 bits are shared.
     - 126 clocks (K = 16) to 182 clocks (K = 128) from the last pair of frame
       m + 15 to the first sample of block m, plus up to 840 after a mode change
       at P = 1.
   * - Beam weighting
     - Queue of 64 corner-turn beats; sample ring of 64 in 32 banks and
       output ring of 64 in 16 banks, in flops
     - An output beat leaves about 19 clocks after the last beat of the last
       pair its words need (18 to 25 measured). The worst backlog for a frame
       sent at one beat a clock is 32 beats (N = 4, M = 8, K = 128). Issue
       waits while the issued words are more than one pair ahead of the
       output, which sends one pair a clock, so the output ring holds at
       most 47 entries. A corner-turn beat is taken when the sample ring has
       room up to its own column of the pair's second bin.
   * - Weight store
     - 2 banks of 4,096 weights read a 32-weight word a clock
     - Table access acks 4 clocks after it is first seen; a beam stays locked
       while ready and for ``WST_RD_LAT`` clocks after its flip.
   * - FFT
     - Commutator delays of 2 x 63 samples in flops, with a valid and a first
       flag per tap; size queues of 1 to 5 blocks per stage (15 in all);
       reorder buffer of 128 pairs; block queue of 24 (21 used at worst)
     - First output beat 103 + K/2 clocks after the first input beat; a block
       behind a larger one waits at most 64 - K/2 clocks more.
   * - Corner turn
     - Ring of 512 beats in 8 RAMs of 512 x 40 bits; frame queue of 32
     - First output 5 + (S - 1) K/2 clocks after a frame's first beat, plus up
       to 192 clocks after a mode change at full load.
   * - Training decimator
     - Per chain a sample RAM of 192 x 320 bits (two buffers of 96 beats of
       one bin pair) and an energy RAM of 64 x 88 bits; one energy
       accumulator of 64 x 88 bits
     - Rows are offered 7 clocks after the frame's last beat and read data
       returns 2 clocks after the request. The skip pulse comes 2 clocks after
       the frame's first beat. A buffer whose last take or read is in clock t
       takes a frame that starts in clock t or later, and the next full buffer
       is offered from clock t + 2.
   * - Training array
     - Per PE a forward queue of 16 - i and a backward queue of i + 1 stream
       elements of 48 bits, a ring of 32 x 96 bits for the delayed u update
       and two reciprocal units. Per chain a row table of 8 rows and 64 busy
       flags. One more reciprocal unit forms 1/lambda.
     - A chain takes a row every N + 6 clocks at full offer. A row retires 37
       (N = 2) to 121 (N = 16) clocks after its take; see "Array and
       interleave".
   * - State store
     - Per PE a d bank of 128 x 74 bits and a u bank of 640 x 48 bits; per
       chain 64 exponents and traces in flops; 128 sweep flags
     - Admission answers 3 clocks after the request and e and T are written
       in that clock. Bank reads return in 2 clocks, and the table port acks 4
       clocks after a request.

The training buffers store a calibration beat as one word in the sample RAM
of the pair's parity, because bins p and p + K/2 have the same parity. A frame
needs ceil(N/4) K/4 words per chain, 96 at most when K N <= 1,408, and a frame
that would need more is never selected. The energy of a bin is summed over the
lanes of each beat and then over the slots in the accumulator.

The state store keeps one entry per RAM word, because the register-file
macros are written without a mask. A table read that meets an array read of
the same bank answers with err, like a read while the array is busy. After a
soft reset the store drops state writes and retires until it sees
``sgr_tst_idle``, so a row cut by the reset cannot clear a sweep flag.

The FFT keeps the delay of every size the same by passing a skipped stage
through its own butterfly with a twiddle of one. The forward direction doubles
both inputs there so the halving cancels. The complex multiply is split over
two clocks. The block size is queued once per stage, and the beat index is
counted again from the first beat wherever it is needed, so only the two flags
travel beside the samples. A soft reset drops every block in flight, and beats
without first outside a block are ignored. For blocks that do not saturate,
with a the peak input over 2^19, the forward output is within 3 + 8a LSB of
(1/K) DFT and a forward and inverse pair returns the input within 0.75K + 4 +
24a LSB. The round-trip error is the bias of round half up, about half an LSB
in every forward bin, which lands near r = 0.

The synthesis bank is transposed: after frame m, bank a (0 to 14) holds the
partial sum of output block m - a as 19-bit I and Q, and the 15 banks of a
generation share one RAM word per pair address. A run ends when a frame of
the other generation leaves the bank's own inverse FFT, and its last 15 blocks
are read out from bank 14 down to 0 while the new run fills the other of two
partial-sum sets. New-run samples wait in an 856-entry output queue. At P = 1
a change from K = 128 to 16 queues 840 samples, which stays as 840 clocks of
extra latency until a change to a larger K or idle input drains it; it never
grows past 840. Synthesis prototype index i sits in bank i[6:3] ^ i[9:7] at row
{i[9:7], i[2:0]}.

The second partial-sum set is needed in full. After a change between two
K = 128 modes at P = 1 the old tail takes 960 clocks to leave, while the new
run fills all 15 banks of its own set by its frame 14, 896 clocks after the
change. The flush empties bank 14 first and bank 0 last but the new run fills
bank 0 first, and both read a word in every clock, so the two cannot share a
set. The output queue holds whole blocks, so sof and gen are
rebuilt at its head and its RAM holds only the eight samples.

The analysis filter bank writes frame f of a mode to history bank f mod 16, so
a window's 16 frames sit in 16 banks. Each bank is a ring to which every frame
appends S rows of K/2 samples, and a new mode appends behind the old one, so the
last old frames stay readable while their blocks drain. The planned 16 x 68
samples per slot fails even in steady state at N = 16, K = 128, P = 4, and 448
samples per bank were needed over every full-rate pair of modes, so the banks
hold 512. The worst wait follows N = 16, K = 128, P = 4 changing to a mode at
full load, because the old frame's 256 clocks of work never drain.

A history word holds snapshots 2i and 2i + 1 of one slot, so a bank is 256
words of 64 bits and fills two register-file macros. The even sample waits in a
register until its partner arrives, and the pair is written in one access.
Every beat still reads one word from each of the 16 banks and takes the half
given by the parity of p.

Prototype coefficient j is stored in RAM {j6, j5^j9, j4^j8, j3^j7} at word
{j9:7, j2:0} of its bank, so the 16 reads of a beat hit 16 RAMs at every K.
Calibration coefficient (n, k) sits in the RAM of lane n mod 4 and of the half
given by the parity of bits 6:3 of k, at address {n div 4, k mod 64}. Bins p and
p + D differ in one of those bits at every K, so a pair always reads two RAMs
and the layout does not depend on K.

The corner turn is a ring rather than a fixed ping-pong, because up to 25
small frames can queue behind a large one after a mode change. A frame is
queued for reading when its last slot's first beat is written and its space
is freed after its last read.

Frame tag
---------

Every beat inside the path carries an ``ib_tag_t``:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - sof
     - First beat of a frame (a column, block, pair or output frame).
   * - gen
     - Mode generation. A unit looks up its mode as ``ctrl_mode[gen]``.
   * - commit
     - A weight commit rides this frame.
   * - rot
     - The frame index since the mode started is even, so the halves swap.

``ctrl_mode`` holds two modes indexed by generation. A mode change writes the
entry of the generation not in use and flips the generation at ingress. A
further change is refused until the egress has put out the first sample of the
new generation, so both entries are never in use by three modes.

Unit interfaces
---------------

The nets of ``ib_top`` are the contract between units. Beat formats are the
packed structs of ``ib_pkg``.

.. list-table::
   :header-rows: 1

   * - Interface
     - Beat
     - Rules
   * - ing to afb
     - ``ib_col_t`` and four ``ib_in_t``
     - At most one column a clock. Columns of a snapshot in order; a snapshot's
       column 0 at least P clocks after the previous one. Lanes outside
       ``lane_en`` carry zero.
   * - afb to fft
     - ``ib_blk_t`` and four ``ib_pair_t``
     - A block is D beats on consecutive clocks starting with ``first``. Blocks
       in frame order, slot order inside a frame; gaps only between blocks.
   * - fft to cal, cal to ctn
     - as afb to fft
     - Same block rules; output beat p carries bins (p, p + D).
   * - ctn to bwe
     - ``ib_ctb_t`` and four ``ib_pair_t``
     - For p = 0 .. D-1 and c = 0 .. S-1 in that order, one beat of column c of
       pair p; any gaps.
   * - bwe to wst
     - word address, 32 bank selects
     - Read data returns ``WST_RD_LAT`` clocks later, each weight taken from the
       bank its select bit names. Each frame reads words 0 to ceil(K M N / 32)
       - 1 in order, at most one a clock. ``bwe_wst_frame`` is asserted once per
       frame, in the clock of the previous frame's last read or later and at
       least one clock before the frame's first read; a read in the pulse
       clock still uses the old flags, and the flags update at that clock edge.
       A soft reset is not a mode change, so the flags it keeps stay in force.
   * - bwe to sfb
     - ``ib_bpr_t`` and eight ``ib_pair_t``
     - One beat per pair p of a frame with every beam's (Z[p], Z[p + D]); any
       gaps.
   * - sfb to egr
     - ``ib_osm_t`` and eight ``ib_out_t``
     - One beat per output sample n with every beam's y[n]; sof when n mod D
       is 0.

Control handshakes
~~~~~~~~~~~~~~~~~~

- A table request is held from the clock after the APB decode through the
  owner's ack clock, then stays low for at least one clock. Each owner gives
  one ack per request, with err and data in the same clock, within 8 clocks; a
  later ack is ignored.
- Ingress acks a mode or commit request while it is high, and
  ``ing_ctrl_gen`` shows the new generation no later than the clock after the
  mode ack. A request is low for at least one clock after every ack.
- During a soft reset ``egr_ctrl_quiet`` is sampled from the second clock of
  hold, and the one-clock clear comes no sooner than the third.
- The weight store pulses ``wst_ctrl_commit_seen`` for every frame carrying a
  commit; control tracks up to 255 in flight.

Weight layout
-------------

A bank holds the weights of one mode in the order the engine walks them. Bin k
has walk position ``q(k) = 2 (k mod D) + (k div D)``, so pair p's two bins are
adjacent, and weight (beam b, bin k, element n) sits at flat index ``(q(k) M +
b) N + n``. Word ``index div 32`` holds it in slot ``index mod 32``. Index
conversion uses small multipliers and no divider.

RAMs
----

Every array over 4,096 bits sits behind ``ib_ram_1r1w`` or ``ib_ram_1rw``.
Data RAMs are not reset, so every reader of history, state or a table is gated
by a fill count or a valid flag.

Training
--------

The training half of the adaptive core turns calibrated frames into a per-bin
triangular factor of the exponentially weighted covariance. Three units do the
work: the training decimator ``ib_trn`` copies selected frames into a
double-buffered training buffer, the SGR array ``ib_sgr`` runs squared Givens
rotations on two chains of eight PEs, and the state store ``ib_tst`` holds D,
U, a block exponent and a trace for every bin. The beams keep flowing while
the array trains, and nothing in the main path waits for it.

Frame selection
~~~~~~~~~~~~~~~

Analysis frames of a mode are numbered f = 0, 1, ... from the start of the
mode, as samples are. Frame f is selected when ``f mod R = 0``, the mode has
TRAIN set and ``CTRL.TRAIN_EN`` is 1 at the frame's first calibrated beat.
A selected frame is copied whole into a free training buffer. If both buffers
hold rows that the array has not taken, the frame is skipped, counted in
``TRAIN_SKIP_CNT`` and flagged in ``IRQ_STATUS.TRAIN_SKIP``. Skipped frames are
therefore consecutive selected frames, and the first selected frame that starts
after a buffer frees is trained. Clearing ``TRAIN_EN`` in mid-frame lets the
frame being copied finish, so no half frame is ever trained.

A buffer offers its rows once the whole frame is written. Row k holds the
calibrated samples ``X'[n][k]`` for n = 0 .. N-1 and its energy
``E = sum_n (re^2 + im^2)``, exact in LSBs of 2^-36. A buffer is free again
when the array has read every row of it. When a frame of a new generation is
selected, buffers that still hold rows of the old generation are dropped.

The array takes one row per ``T_row(N) = ceil((N + 8)/2)`` clocks at least, so
with ``R P >= 2 T_row(N)`` (rule 10) a frame's rows are read before the frame
after next is selected and no frame is skipped in steady state. Skips can
occur after a mode change or a soft reset while in-flight rows of the old mode
drain.

PE float
~~~~~~~~

Scalars of the update whose range the block exponent does not bound are held
as a PE float ``(m, x)`` of value ``m 2^x``, with m zero or in ``[2^23, 2^24)``
and x a signed exponent of ``PF_E_W`` bits. All operations truncate.

- ``pf(a)`` for an integer a > 0: with b the bit length of a, ``m = a >>
  (b - 24)`` and ``x = b - 24`` (a left shift when b < 24). ``pf(0) = (0, 0)``.
- ``mul(A, B)``: with ``P = A.m B.m``, ``(P >> 24, A.x + B.x + 24)`` when ``P
  >= 2^47``, else ``(P >> 23, A.x + B.x + 23)``. A zero operand gives zero.
- ``add(A, B)`` for A.x >= B.x: ``S = A.m + (B.m >> (A.x - B.x))``, then ``(S
  >> 1, A.x + 1)`` when ``S >= 2^24``, else ``(S, A.x)``. A shift of 24 or more
  gives zero.
- ``rcp(A)`` for A.m != 0: ``Q = floor(2^47 / A.m)``; ``(2^23, -46 - A.x)``
  when ``Q = 2^24``, else ``(Q, -47 - A.x)``. The RTL forms Q from a table seed
  and Newton steps and corrects the last bit, so the result is exact (see
  below).
- ``sh(A, s) = (A.m, A.x + s)``.
- ``int(A)`` rounds to an integer: ``A.m << A.x`` when A.x >= 0, else
  ``rnd(A.m, -A.x)``.

Every PE has its own reciprocal unit, ``ib_sgr_rcp``, which takes one
operand a clock and answers seven clocks later. With ``f = m 2^-24``:

- A 64-entry table, indexed by the six mantissa bits below the leading one,
  gives a 10-bit seed y0 of 1/f and its square.
- The first Newton step, ``y1 = 2 y0 - f y0^2``, uses the top 15 bits of m.
- The second step, ``y2 = y1 + y1 (1 - f y1)``, uses all of m.
- ``floor(2^23 y2)`` is then at most one short of Q, and one remainder test
  adds the missing unit when ``(Q + 1) m <= 2^47``.

Every step truncates, so y2 never exceeds 1/f. The test ``rcp_exhaustive``
(``make test``) checks all 2^23 mantissas against the division.

SGR update
~~~~~~~~~~

We store D and the unit upper triangle U of every bin, scaled by ``2^e`` with
e the bin's block exponent, so that ``U^H D U`` equals the conjugate of
``Phi = sum_t lambda^(n-t) x_t x_t^H`` in LSBs of 2^-36 times ``2^e``. Entry
d_j is an unsigned integer of ``SGR_D_W`` bits. Entry u_ji (i > j) is complex
with parts of ``SGR_U_W`` bits and LSB ``2^-SGR_U_FRAC``. lambda is ``L /
2^16`` with L the ``LAMBDA`` register, sampled when the row is admitted, and
``lam(v) = rnd(L v, 16)``.

A row of bin k is admitted with the shift s and the new exponent e of the
next section, and with ``linv = sh(rcp(pf(L)), 16)``. It enters as the stream
x_0 .. x_{N-1} (the calibrated samples sign-extended to ``SGR_X_W`` bits) with
the row weight ``w = (2^23, -23)``, which is 1/g. Visit j = 0 .. N-1 reads d_j
and u_ji, consumes the stream head ``x_j``, passes ``x'_i`` for i > j to visit
j + 1 and writes d_j and u_ji back:

1. Shift the stored value: ``ds = rnd(d_j, s)`` for s > 0, ``d_j << -s``
   otherwise, saturated to ``SGR_D_W`` bits. ``q = sh(rcp(pf(d_j)), s)``, or zero when d_j = 0.
2. ``p = re(x_j)^2 + im(x_j)^2``, exact.
3. ``gam = rcp(w)``, or zero when w is absorbed.
4. ``c = int(sh(mul(gam, pf(p)), -e))``, or 0 when gam or p is zero.
5. ``d'_j = min(lam(ds) + c, 2^SGR_D_W - 1)``.
6. ``kap = sh(mul(gam, rcp(pf(d'_j))), -e)``, or zero when gam or d'_j is zero.
7. The next row weight: w stays absorbed; otherwise it stays w when p = 0; it
   becomes absorbed when ``ds = 0``; else ``w' = add(w, sh(mul(mul(pf(p), q),
   linv), -e))``, and a w' of ``2^PF_W_INF`` or more becomes absorbed.
8. For each i > j, in stream order:
   ``x'_i = sat(x_i - rnd(x_j u_ji, SGR_U_FRAC), SGR_X_W)``, the complex
   product exact. With ``b`` the bit length of ``max(|re(x_j)|, |im(x_j)|)``,
   ``kx = rnd(conj(x_j) kap.m, b)`` per part, and ``t = kap.x + b +
   SGR_U_FRAC``, ``du = rnd(kx x'_i, -t)`` per part for t < 0 and ``(kx x'_i)
   << t`` otherwise, clamped to ``+-2^SGR_U_W``. Then ``u'_ji = sat(u_ji + du,
   SGR_U_W)``.

The write-back of step 5 is stored with ``q' = rcp(pf(d'_j))`` beside it, so
the next row's step 1 costs no reciprocal. In exact arithmetic these steps are
``d' = lambda d + g |x_j|^2``, ``k = g conj(x_j) / d'``, ``u' = u + k x'`` and
``1/g' = 1/g + |x_j|^2 / (lambda d)``, with ``g = 2^-e`` at entry. A visit with
d = 0 and x_j != 0 absorbs the row (u_ji becomes x_i / x_j and later visits see
g = 0). A visit with d = 0 and x_j = 0 passes the row and g on, so a muted
element does not stop the training of the others.

Renormalization and trace
~~~~~~~~~~~~~~~~~~~~~~~~~

The store keeps, for every bin, the exponent e (``EXP_W`` bits, from EXP_MIN
to EXP_MAX) and the trace T of ``SGR_D_W`` bits in the units of D. T bounds
every d_j of the bin, so the shift is chosen from T and the row energy E alone
when the row is admitted:

- ``bT`` is the bit length of T, and ``bE`` is 0 when E = 0, else ``max(0,
  bitlen(E) - e)``. ``top = max(bT, bE)``.
- When ``top > SGR_HEAD``, ``s = min(top - SGR_HEAD, EXP_MAX - e)``.
- Otherwise, when T or E is nonzero and ``top < SGR_HEAD - SGR_UP_GAP``, ``s =
  -min(SGR_HEAD - top, e - EXP_MIN)``.
- Otherwise s = 0.

The new exponent is ``e + s``, and the trace becomes ``T' = min(lam(Ts) + Es,
2^SGR_D_W - 1)``, with Ts shifted as ds is and ``Es = rnd(E, e + s)`` for
``e + s > 0``, ``E << -(e + s)`` otherwise. Both are written at admission. After
the shift T and the row's share each stay below ``2^SGR_HEAD``, so no d_j
reaches its top bit. A bin with T = 0 and E = 0 is never shifted, so an
all-zero bin keeps its exponent however long it runs. At EXP_MAX the values
saturate instead.

Array and interleave
~~~~~~~~~~~~~~~~~~~~

Chain c holds PEs 0 to 7 and trains the bins of parity c, local bin ``b = k
div 2``. Visit j runs on PE ``min(j, N-1-j)``, so a row streams out along the
chain and back, and each PE carries N + 1 cell operations per row. A visit
processes one stream element a clock. Each PE has a forward and a backward
input queue, each holding at least one whole visit. Backward visits go first,
and a visit starts only when its destination queue can take its whole output.
The backward chain ends at PE 0, which always drains, so the chain cannot
deadlock.

A PE decides on a visit four clocks before it pops the visit's head. At the
decision it reserves room in the destination queue and reads d and q and the
first u word, so every read is back by the time the head is popped, and it
announces the visit to the destination two clocks later. The first x' of a
visit enters the next queue two clocks after the head, and the next visit
pops it in the clock after, so a row advances three clocks per visit. The
forward queue of PE i holds 16 - i elements and the backward queue i + 1,
which is one visit of the longest mode. Each queue also keeps the row tags of
its announced visits.

A chain keeps up to eight rows in flight in a row table, indexed by row tag,
with the bin, L, linv, the shift and exponent from the store, and the current
row weight w. Visit j writes w for visit j + 1 eight clocks after its head, and
visit j + 1 reads it six clocks after its own head, so the w recurrence never
holds up the stream. The gain is ready 29 clocks after the head, so each x'
and the u it was formed with wait in a 32-entry ring. d and q are written 24
clocks after the head and u word m of the visit 33 + m clocks after it. The
row retires 30 clocks after the head of its last visit, which is after every
write of the row.

Admission waits at least N + 6 clocks after the previous take of the chain.
Taking rows faster only queues them inside the chain and lengthens the retire
latency, while at N + 6 every row follows the same schedule. The figures below come from the array
testbench at full offer (``make test``, tests ``sgr_low_n``, ``sgr_mid_n``,
``sgr_high_n`` and ``sgr_rate``). The testbench measures the rows per clock of
the array over whole frames, and the bound checker prints the shortest take
interval and the largest retire latency per N.

.. list-table:: Row rate and retire latency
   :header-rows: 1

   * - N
     - Take interval of a chain (clocks)
     - Clocks per row of the array, over a frame
     - T_row(N)
     - Largest take to retire (clocks)
   * - 2
     - 8
     - 3.94 (K = 32)
     - 5
     - 37
   * - 3
     - 9
     - 4.43 (K = 32)
     - 6
     - 40
   * - 4
     - 10
     - 4.96 (K = 64)
     - 6
     - 43
   * - 5
     - 11
     - 5.46 (K = 64)
     - 7
     - 50
   * - 6
     - 12
     - 5.81 (K = 16)
     - 7
     - 52
   * - 7
     - 13
     - 6.47 (K = 128)
     - 8
     - 59
   * - 8
     - 14
     - 6.89 (K = 32)
     - 8
     - 61
   * - 9
     - 15
     - 7.47 (K = 128)
     - 9
     - 63
   * - 10
     - 16
     - 7.94 (K = 64)
     - 9
     - 76
   * - 11
     - 17
     - 8.43 (K = 64)
     - 10
     - 79
   * - 12
     - 18
     - 8.93 (K = 64)
     - 10
     - 87
   * - 13
     - 19
     - 9.19 (K = 16)
     - 11
     - 90
   * - 14
     - 20
     - 9.84 (K = 32)
     - 11
     - 108
   * - 15
     - 21
     - 10.42 (K = 64)
     - 12
     - 112
   * - 16
     - 22
     - 10.91 (K = 16), 10.96 (K = 64)
     - 12
     - 121

The retire latency stays below 150 clocks at N = 16, so at K = 16 the eight
bins of a chain come round again (8 x 22 = 176 clocks) after their rows have
retired, and no take waits on a busy flag.

Admission is round-robin over the chain's local bins that have a row on offer.
A bin has a busy flag, set at admission and cleared when the row's last state
write lands, and only idle bins are admitted. A row's generation selects the
mode (N, K). When the next row on offer has another generation, the array stops
admitting, lets every row in flight retire, has the store sweep, and goes on in
the new mode.

State layout and sweep
~~~~~~~~~~~~~~~~~~~~~~

Each PE owns two banks of ``ib_tst``. PE i of chain c serves the rows ``jl =
i`` and ``jh = N-1-i`` when ``i <= jh``; the other PEs are idle in that mode.

- The d bank holds ``ib_dq_t`` words (d and its reciprocal q) at address ``2b``
  for row jl and ``2b + 1`` for row jh.
- The u bank holds ``ib_u_t`` words at ``b (N - 1) + o``, with ``o = i' - jl -
  1`` for u_jl,i' and ``o = (N - 1 - jl) + (i' - jh - 1)`` for u_jh,i'. When jl
  = jh only the first group exists.

A sweep sets every bin to D = 0, q = 0, U = I, e = 0 and T = 0. It is a
per-bin flag, set for every bin at once after rst_n, a soft reset and a mode
change, so it takes one clock. A flagged bin reads as swept, and its flag
clears when its first row retires, because every visit of a row writes its
d_j and all its u_ji. The store ignores state writes of a row that was in
flight at a soft reset.

Training interfaces
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Interface
     - Beat
     - Rules
   * - cal to trn
     - as cal to ctn
     - The decimator listens to the corner turn's input and never stalls it.
   * - trn to sgr, per chain
     - ``ib_trn_offer_t``; read request of local bin and element;
       ``ib_trn_elem_t``
     - ``avail`` shows the rows of the oldest full buffer. The array takes a
       bin with a one-clock ``take`` pulse (the bit clears the next clock),
       then reads its N elements, data returning ``TRN_RD_LAT`` clocks after
       the request. The buffer frees once every row is taken and read. The
       take is registered, so it names a bin that was on offer in the clock
       before; a bin dropped in that clock is still read and trained, and a
       generation change sweeps its result.
   * - sgr to tst, admission, per chain
     - bin, energy; ``ib_adm_t``
     - The answer returns ``TST_ADM_LAT`` clocks after the request; the
       store updates e and T then.
   * - sgr to tst, per PE
     - d bank and u bank read and write, with the bin
     - Read data returns ``TST_RD_LAT`` clocks after the request, through the
       sweep flag of the bin.
   * - sgr to tst, retire, per chain
     - bin
     - The row's last state write has landed; the bin's sweep flag clears.

Accuracy
~~~~~~~~

Each row should take the factor ``F = U^H D U 2^e`` to ``lambda F +
conj(x x^H)``. We bound the defect of one row, in Frobenius norm and in LSBs of
2^-36, by the sum of four terms taken from the formats:

- 1.5 LSB of d per visit for the shift, lam and int roundings (1 LSB when the
  row does not shift down), times ``2^e (1 + sum_i |u_ji|^2)``.
- Half an LSB of u per part, ``rho = 2^-(SGR_U_FRAC+1) sqrt(2)`` per entry, as
  ``2^e d_j (2 |u_j| rho_j + rho_j^2)`` over row j.
- Half an LSB per part of every x'_i at every visit, which changes the energy
  left in the stream by at most ``2 sqrt(E) |delta| + |delta|^2``.
- The PE float truncations, ``(8N + 8) 2^-(PF_M_W-1)`` relative to the row
  energy and to each diagonal gain. On a down shift we add ``0.5 / ds`` for
  every nonzero ds, because q comes from the unshifted d.

After many rows the error is at most the lambda-weighted sum of these row
bounds, and the trace register stays within a lambda-weighted 1.5 LSB per row
of the exact weighted energy. ``make model-test`` checks all three on 400 to
1,000 random rows at N = 2, 5, 11 and 16 and LAMBDA = 0xFF00 and 0xFFFF, with
row powers spread over 60 dB. The largest row defect was 0.84 of its bound. The
factor agreed with the float64 factor to 1.6e-5 of its norm and the trace to
1.4e-6 of the weighted energy.

A swept bin takes ``u_ji = x_i / x_j`` from its first rows, so u saturates at
+-8 when an element is more than eight times the pivot element. That error
decays as lambda^t, and the tests start every bin with N identity rows to stay
clear of it. At LAMBDA = 0x8000 the memory is about two rows, so a factor with
N > 2 is close to singular and u leaves its range on random rows. The bound is
checked only at N = 2 there, where the trace agreed to 1.1e-5.


Adaptive core (not built)
-------------------------

The rest of the adaptive core is specified here at the level of its behaviour
so the main path leaves room for it. None of it is in the RTL yet.

- **Loading and solver.** Loading s_k = max(eps E_k / N, s_floor 2^-e_k) is
  applied to a working copy. The solver runs the forward solve U^T z = a with a
  unconjugated, s = z^H D^-1 z, then conj(U) w~ = D^-1 z and w = w~ / s.
- **Steering generator.** a_n(f_k) = exp(-j 2 pi f_k tau_n) from a delay table
  of 8 beam sets and 256 scan directions.
- **Spectrum scan and AXI4 writer.** P = 2^e_k / s per direction and bin, per
  bin or summed, as IEEE-754 binary32, written by INCR bursts of up to 16
  beats that never cross 4 KB. A soft reset lets every accepted burst finish
  its data beats and collects its response before the writer is cleared, so
  the interconnect never sees a cut burst.
- **Job scheduler.** A refresh starts at an update boundary once the current
  training frame has been issued and the previous refresh's commit has taken
  effect; a boundary that finds a refresh running or uncommitted is skipped and
  counted. The effective freeze and override masks are held from the start of a
  refresh until all its flips have passed the engine. A scan yields to a refresh
  at the next (direction, bin) item and to training between bins; a scan that
  has yielded gets its next bin after at most two training frames, with a
  refresh still first, so every job progresses within a bound.
