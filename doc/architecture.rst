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
   * - Egress sample y
     - 16 + 16
     - 2^-15
     - +-1

The widths are named in ``ib_pkg`` (``DP_W``, ``TW_W``, ``CAL_W``, ``WGT_W``)
together with the rounding shifts. The wordlength study sets them and records
its margins in ``doc/wordlength.rst``.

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
output sample n of the mode is::

   y[n] = sat(rnd(sum_{m in F(n)} g[n - n0(m)] * z'_m[(n - n0(m)) mod K], 18), 16)

where F(n) holds the frames m of the mode with ``0 <= n - n0(m) < 8K``, which
are ``n div D`` to ``n div D + 15``. Frames that never arrive because the mode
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
     - History per lane 16 x 512 x 32 bits; prototype 2 x 16 x 64 x 16 bits;
       block queue of 40
     - A block starts 13 to 258 clocks after the column holding its last
       sample; the table port acks 3 clocks after a request.
   * - Calibration
     - 2 banks x 8 RAMs of 256 x 32 bits, one per lane and pair half
     - 5 clocks; the table port acks 3 clocks after a request.
   * - Synthesis filter bank
     - Per beam: input ring of 128 pairs, partial sums 2 x 15 x 64 x 80 bits;
       output queue 1,024 x 258 bits; prototype 2 x 16 x 64 x 16 bits
     - 125 clocks (K = 16) to 181 clocks (K = 128) from the last pair of frame
       m + 15 to the first sample of block m, plus up to 840 after a mode change
       at P = 1.
   * - Beam weighting
     - Queue of 64 corner-turn beats; sample and output rings of 64 in flops
     - An output beat leaves about 20 clocks after the last beat of the last
       pair its words need (19 to 26 measured). The worst backlog for a frame
       sent at one beat a clock is 32 beats (N = 4, M = 8, K = 128).
   * - Weight store
     - 2 banks of 4,096 weights read a 32-weight word a clock
     - Table access acks 4 clocks after it is first seen; a beam stays locked
       while ready and for ``WST_RD_LAT`` clocks after its flip.
   * - FFT
     - Reorder buffer of 128 pairs; block queue of 24 (21 used at worst)
     - First output beat 103 + K/2 clocks after the first input beat; a block
       behind a larger one waits at most 64 - K/2 clocks more.
   * - Corner turn
     - Ring of 512 beats in 8 RAMs of 512 x 40 bits; frame queue of 32
     - First output 5 + (S - 1) K/2 clocks after a frame's first beat, plus up
       to 192 clocks after a mode change at full load.

The FFT keeps the delay of every size the same by passing a skipped stage
through its own butterfly with a twiddle of one. The forward direction doubles
both inputs there so the halving cancels. The complex multiply is split over
two clocks. A soft reset drops every block in flight, and beats without first
outside a block are ignored. For blocks that do not saturate, with a the peak
input over 2^19, the forward output is within 3 + 8a LSB of (1/K) DFT and a
forward and inverse pair returns the input within 0.75K + 4 + 24a LSB. The
round-trip error is the bias of round half up, about half an LSB in every
forward bin, which lands near r = 0.

The synthesis bank is transposed: after frame m, bank a (0 to 14) holds the
partial sum of output block m - a as 40-bit I and Q. A run ends when a frame of
the other generation leaves the bank's own inverse FFT, and its last 15 blocks
are read out from bank 14 down to 0 while the new run fills the other of two
partial-sum sets. New-run samples wait in a 1,024-entry output queue. At P = 1
a change from K = 128 to 16 queues 840 samples, which stays as 840 clocks of
extra latency until a change to a larger K or idle input drains it; it never
grows past 840. Synthesis prototype index i sits in bank i[6:3] ^ i[9:7] at row
{i[9:7], i[2:0]}.

The analysis filter bank writes frame f of a mode to history bank f mod 16, so
a window's 16 frames sit in 16 banks. Each bank is a ring to which every frame
appends S rows of K/2 words, and a new mode appends behind the old one, so the
last old frames stay readable while their blocks drain. The planned 16 x 68
words per slot fails even in steady state at N = 16, K = 128, P = 4, and 448
words per bank were needed over every full-rate pair of modes, so the banks
hold 512. The worst wait follows N = 16, K = 128, P = 4 changing to a mode at
full load, because the old frame's 256 clocks of work never drain.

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

Adaptive core (not built)
-------------------------

The adaptive core is specified here at the level of its behaviour so the main
path leaves room for it. None of it is in the RTL yet.

- **Training decimator.** One analysis frame in R is copied, after
  calibration, into a double-buffered training buffer together with each row's
  energy. A frame selected while both buffers are busy is skipped and counted.
- **SGR training array.** Sixteen complex PEs as two chains of eight, chain 0
  for even bins and chain 1 for odd ones. A row of bin k is N visits and visit
  j runs on PE min(j, N-1-j) of its chain. The update is the squared Givens
  rotation on D and the unit upper triangle U with the row weight carried as
  1/g, and lambda applied to d. A visit with d = 0 and x_j != 0 absorbs the row;
  with d = 0 and x_j = 0 it passes the row and g on. Each PE has separate
  forward and backward input queues of at least one visit, backward visits go
  first, and a visit starts only when its destination queue can take all of its
  output. The row interval is ceil((N + 8)/2) clocks, 12 at N = 16.
- **Bin interleave.** Admission is round-robin over a chain's bins; a bin's
  busy flag is set at admission and cleared when its last state write lands, and
  only idle bins are admitted.
- **State store.** Sixteen banks of 768 entries of D and U plus a per-bin block
  exponent, largest-d tracking and trace E_k kept in the units of D. A row whose
  energy would exceed the headroom renormalizes the bin on the fly; a bin whose
  largest d is nonzero and below a low watermark is shifted up; e_k saturates.
  Reset, soft reset and a mode change sweep every bin to D = 0, U = I.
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
