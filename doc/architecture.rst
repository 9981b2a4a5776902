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
   * - Calibration c
     - 16 + 16
     - 2^-14
     - +-2
   * - Weight w, mantissa m and exponent EXP
     - 14 + 14, and 4
     - 2^(EXP-17)
     - +-2^(EXP-4)
   * - Synthesis partial sum s
     - 19 + 19
     - 2^-17
     - +-2
   * - Egress sample y
     - 16 + 16
     - 2^-15
     - +-1

The widths are named in ``ib_pkg`` (``DP_W``, ``TW_W``, ``CAL_W``,
``WGT_M_W``, ``WGT_EXP_W`` and the bias ``WGT_BIAS``) together with the
rounding shifts, and the partial sum width is ``PSUM_W`` of ``ib_sfb_engine``.

A weight is one 32-bit word, ``ib_wgt_t``, with the mantissa parts re in bits
13:0 and im in bits 27:14 (signed) and EXP in bits 31:28 (unsigned). Its value
is ``(re + j im) 2^(EXP - 17)``, so EXP 0 gives an LSB of 2^-17 and EXP 15 a
range of +-2048. Unity is re = 4096 at EXP 5 (0x50001000), and the word 0 is a
zero weight. A weight has many words, and the engine takes any of them. The wordlength study sets them and records its margins in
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

   Z[b][k] = sat(rnd(sum_{n=0..N-1} (conj(m[b][k][n]) * X'[n][k]) * 2^EXP[b][k][n], 17), 20)

with m and EXP the mantissa and exponent of weight w[b][k][n]. Each product is
scaled by its own exponent, and the sum is exact, so the output LSB stays
2^-18 whatever the exponents. w comes from the bank that beam b's generation selects for the whole frame. A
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
     - Queue of 512 corner-turn beats in 24 macros; sample ring of 64 in 32
       banks and output ring of 64 in 16 banks, in flops
     - An output beat leaves about 20 clocks after the last beat of the last
       pair its words need (19 to 26). Issue waits while the issued
       words are more than one pair ahead of the output, which sends one pair
       a clock, so the output ring holds at most 47 entries. After mode
       changes the engine can fall up to 496 clocks behind the corner turn.
       The queue bound and the ring rule are given below the table.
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
     - Ring of 512 beats in one RAM of 512 x 320 bits; frame queue of 32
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
       elements of 54 bits, a delay line of 27 x 112 bits for the delayed u update
       and two reciprocal units. Per chain a row table of 8 rows and 64 busy
       flags. One more reciprocal unit forms 1/lambda.
     - A chain takes a row every N + 6 clocks at full offer. A row retires 37
       (N = 2) to 121 (N = 16) clocks after its take; see "Array and
       interleave".
   * - State store
     - Per PE a d bank of 128 x 74 bits and a u bank of 640 x 58 bits; per
       chain 64 exponents and traces in flops; 128 sweep flags
     - Admission answers 3 clocks after the request and e and T are written
       in that clock. Bank reads return in 2 clocks, and the table port acks 4
       clocks after a request.

The engine takes the head beat of its input queue when the sample ring has
room for it::

   W - R' + N + min(4 (c + 1), N) <= 64

Ring positions count samples in flat order across frames. W is the position
after the last whole pair taken, c is the beat's column and R' is the lowest
sample the engine still needs after this clock's issue:

- the frame base when a frame starts,
- the end of the frame when its last word issues and no frame waits,
- the lowest sample of the next word when another word issues,
- otherwise the lowest sample of the word that waits.

The lowest sample of a word whose first product is (bin position q, beam b,
element n) is q N + n when b = M - 1 and q N otherwise.

A taken beat is written into the ring in the next clock, after the word issued
with it has read its window. A word issues once the ring holds every sample up
to the end of the pair of its last product (the end of the frame for the last
word of a frame) and no more than one pair is issued ahead of the output.

A pair counts as held from the clock after its last beat is taken, which is the
clock in which that beat sits in the 337-bit holding register and is written
into the ring. A word issued in that clock reads its window a clock later, from
the ring, after the write has landed. It therefore gets the new samples and
not those 64 positions older, and the holding register needs no read path.

With this rule the queue holds at most one beat at P = S for M = 1 and N = 11,
13, 14 and 15 (``bwe_rate_*``, ``make test``), so a corner turn at full rate is
never held back. Counted from the word that waits, the room cost a clock
whenever that word waited for a pair that nearly filled the ring. In those
modes that happens at nearly every pair, and at P = S the clock is never won
back, so the queue overflowed within a few frames. A ring of 128 samples
clears the same modes, but costs 64 more samples of flops, a four-way read
select per bank and a deeper frame queue in each of the four instances. The
rule chosen costs a 337-bit register that holds each taken beat for a clock.

The queue holds 512 beats. A frame leaves the corner turn as a burst of S K/2
beats at one beat a clock, and the engine needs max(S, 2NM/32) clocks a pair,
so a frame of a mode with P > S leaves a backlog that drains before the next
frame. A mode change leaves a longer one. The analysis bank, the FFT and the
corner turn each spend S K/2 clocks on a frame after its last column has
arrived, so after a large frame the small frames of a new mode reach the engine
late, and then back to back while the units ahead of it catch up. In a mode
whose words fill every clock (2NM = 32P) the engine never wins that delay
back. It stays in the queue until the mode ends, and a later mode with more
beats per clock holds the same delay as more beats.

The delay does not add up from change to change. In a legal mode every unit
spends at most a frame's own input time on it: S K/2 <= P K/2 for the analysis
bank, the FFT and the corner turn, and max(S K/2, K N M / 32) <= P K/2 for the
engine. The finish time of a unit that serves frames in order is a maximum over
earlier frames of their arrival plus the work queued since, so the lateness of
a frame behind its own input is at most the largest work of one earlier frame
minus the input time since then, and every later frame can only reduce it.

We bound the queue with the frame-level part of the front model
(``dv/unit/bwe/front_model.py``). It runs every frame through the four units
with the latencies of the unit notes above (an analysis block 13 clocks after
the last column, the first FFT output 103 + K/2 clocks after the first input,
the first corner-turn read 5 + (S - 1) K/2 clocks after the first write) and
their in-order service times. Because the engine takes at most one beat a
clock, the beats waiting at the end of a frame's read are at most the clocks of
engine work left, and those are at most the engine's lateness behind the end
of the read of a frame that waited nowhere. ``--bound`` finds the largest such
lateness over every sequence of legal modes at their smallest P, with a change
allowed after any frame. It searches the free times of the four units per mode
and drops a state that another state of the same mode matches or exceeds,
which is safe because the lateness can only grow with them. ``make
queue-bound`` gives these figures:

.. list-table::
   :header-rows: 1

   * - Case
     - Most beats waiting
     - Modes (N, K, M, P)
   * - Steady state, every legal mode at its smallest P (cycle model)
     - 29
     - (16, 32, 8, 8)
   * - Bound over every sequence of legal modes (``--bound``)
     - 496
     - reached changing from (16, 128, 2, 4) to (2, 16, 1, 1)
   * - Worst pair, every ordered pair for 60 frames (cycle model,
       ``--changes``)
     - 358
     - (16, 128, 2, 4) to (16, 16, 5, 5)
   * - Worst of 60,000 random chains of 2 to 8 modes, 16 to 60 frames each
       (``--search 60000``, the five with the most even-rate fill also run in
       the cycle model)
     - 476
     - (16, 128, 2, 4) for 24 frames, (4, 32, 8, 2) for 40, (4, 32, 4, 1)

The bound is not reached by the pair that gives it, because there the corner
turn is as late as the engine. The worst chain moves the delay into the queue
in a mode of half a beat a clock and then fills every clock with beats. The
cycle model includes the head beat and the ring rule, and its fill stayed at or
below the even-rate fill of the frame model in every chain compared. The queue
keeps 16 beats to spare over the bound. Note that the bound rests on the unit
latencies above: an analysis block, FFT or corner-turn read that started later
than stated for any other reason would add to it.

``bwe_change_chain_worst`` (``make test``) replays the worst chain on the RTL,
each frame sent when the frame model puts it on the corner turn's output, and
measures 475 beats in the queue RAM against the model's 476. The 256-beat
queue of the earlier RTL fails it. ``bwe_change_burst`` and
``bwe_change_burst_worst`` keep the earlier pair schedules, in which the new
mode's first frame comes 192 clocks late right behind the old one (172 and
217 in the model, 171 and 216 measured). That construction missed the delay
of the analysis bank and the FFT.

At the top level the testbench prints the queue's peak fill (``ENGINE QUEUE
PEAK``) at the end of every run. The host pauses the source while it prepares
and commits each change, which drains part of the delay, so the chains stay
below the model:

.. list-table::
   :header-rows: 1

   * - Test
     - Modes (N, K, M, P)
     - Peak
   * - ``top_change_big_small``
     - (16, 128, 2, 4), (16, 16, 5, 5), the worst pair; overflowed the
       256-beat queue
     - 339
   * - ``top_change_chain_worst``
     - the worst chain; the pauses at the last PREPARE and COMMIT drain
       the delay that the second mode kept
     - 221
   * - ``top_change_chain``
     - (16, 32, 8, 8), (16, 32, 5, 5), (16, 16, 5, 5), 30 frames each
     - 51
   * - ``top_change_chain_short_pause``
     - the same, with the tables and weights kept after the first change, so
       the host stops the source for about 30 clocks at each PREPARE
     - 66
   * - ``top_change_chain_long``
     - eight changes among the three modes, every ordered pair
     - 95
   * - ``top_change_chain_long_short_pause``
     - the same with short pauses
     - 95
   * - ``top_sweep_ci``
     - 28 modes, every M = 1 mode with N = 11 (K >= 64) or N = 13 to 15
     - 95

The training buffers store a calibration beat as one word in the sample RAM
of the pair's parity, because bins p and p + K/2 have the same parity. A frame
needs ceil(N/4) K/4 words per chain, 96 at most when K N <= 1,408, and a frame
that would need more is never selected. The energy of a bin is summed over the
lanes of each beat and then over the slots in the accumulator.

The state store keeps one entry per RAM word, because the register-file
macros are written without a mask. A table read that meets an array read of
the same bank answers with err, like a read while the array is busy. A table
read in a mode with TRAIN = 0 decodes to no entry and reads no bank, because
such a mode may need more entries than the banks hold. After a soft reset the
store drops state writes and retires until it sees ``sgr_tst_idle``, so a row
cut by the reset cannot clear a sweep flag.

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
- Ingress acks a mode request while it is high, and ``ing_ctrl_gen`` shows
  the new generation no later than the clock after the mode ack. Ingress sees
  a request two flops late, so it can still ack a commit request in the three
  clocks after control has withdrawn it, and control counts every commit ack.
  A request is low for at least one clock after every ack.
- During a soft reset ``egr_ctrl_quiet`` is sampled from the second clock of
  hold, and the one-clock clear comes no sooner than the third.
- The weight store pulses ``wst_ctrl_commit_seen`` for every frame carrying a
  commit; control tracks up to 255 in flight. A frame that reaches the engine
  in the clock of a soft reset's clear flips nothing and gives no pulse, and
  control clears its count in that clock.
- ``ctrl_wst_abort`` comes one clock after control accepts a command that
  prepares, or after a soft reset starts. ``ctrl_wst_prepare`` comes in the
  same clock, or later when frames carrying a commit are still on their way
  to the engine or a withdrawn commit request can still be acked. The store drops solver writes and done masks from the abort
  until the prepare or the clear, and from the prepare until the new mode's
  first frame or the clear. A prepare in the clock of the clear is ignored.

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
by a fill count or a valid flag. ``ib_ram_1r1w`` takes a write mask of one bit
per ``MASK_W`` data bits, which drives the bit mask of the register-file
macros. The weight banks use it to keep two slots in one 64-bit word.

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
when the array has read every row of it. When a frame of another generation
reaches the decimator, selected or not, the buffers of the old generation drop
the rows the array has not yet taken, and a buffer still being filled is
dropped whole. Rows already taken still retire, and the sweep of section Array
and interleave clears them. Old rows therefore never outlive the first frame
of the next mode. Without this a mode with TRAIN = 0 would leave them on
offer, and the mode after it, which has the same one-bit generation, would
take them as its own.

The array takes one row per ``T_row(N) = ceil((N + 8)/2)`` clocks at least, so
with ``R P >= 2 T_row(N)`` (rule 10) a frame's rows are read before the frame
after next is selected and no frame is skipped in steady state. Skips can
occur after a mode change or a soft reset while in-flight rows of the old mode
drain.

Update boundaries
~~~~~~~~~~~~~~~~~

The decimator counts the frames of a training mode from the mode's start or
the last boundary. Frame f is an update boundary when the count is at least
U, the ``UPDATE_PERIOD`` value in the clock before the frame's first calibrated beat, and the
count then restarts, so lowering U below the count gives a boundary at the
next frame, so with a fixed U the boundaries are frames U, 2U and
so on. U = 0 gives none. ``trn_ctrl_boundary`` pulses in the clock after
that beat.

Each buffer records whether it was filled at or after the last boundary or
mark. While ``slv_trn_hold`` is high such a buffer is not offered, so the
array trains exactly the frames selected before the boundary, and rows of
later frames wait. ``trn_slv_early`` is high while a buffer filled before
the boundary still holds rows, which tells the solver when the array is
done with them.

A scan group or a dump hold has no boundary of its own. The solver raises the
hold for it with a one-clock ``slv_trn_mark``, which records the buffers as a
boundary does but is not counted as one and gives no ``trn_ctrl_boundary``
pulse. A boundary records the buffers only when control takes it, that is
when it starts a refresh or has the solver latch one. A boundary that control
skips, during a refresh hold or while the last refresh's commit has not taken
effect, leaves the records as they are. So the frames that waited behind a
scan group or a dump train before the refresh, and a frame selected after a
skipped boundary trains before the refresh that a later boundary latches, as
it would without the hold.

Control decides on a boundary in the clock of the pulse and registers the
decision, so ``ctrl_trn_take`` pulses in the clock after it, and the
decimator records the buffers at the end of that take clock. The buffer given
to the boundary frame in the pulse clock stays late, and so does a buffer
given out in the take clock. Until the records change, the buffers filled
before the boundary still count as late:

- ``trn_slv_early`` follows the records, so it is right from the clock after
  the take. A refresh reads it no earlier, because ``ctrl_slv_start`` comes
  two clocks after the boundary clock. A scan group or a dump that still
  waits for the array and whose drain ends in the take clock takes the
  array, and the refresh it latches runs after it.
- While a scan group or a dump holds training, a buffer filled before the
  boundary is offered from the clock after the take.

The decimator masks its offer with the hold registered one clock, so no path
runs from the solver through the decimator into the array. In the clock the
hold rises the offer still follows the previous clock. This admits nothing
late, because the array takes a bin only after seeing it on offer in two
consecutive clocks, and a mark clears the records at the same edge that
registers the hold.

The test ``trn_hold`` drives the hold as the solver does. It raises the hold
a few clocks after each boundary, takes the array once early is low and no
row is in flight, and releases it 50 to 400 clocks later. It checks that a
buffer filled after the boundary is not offered while the hold is up, and
that every buffer filled before it has been read when the array is taken.
The test ``trn_mark`` does the same for scan groups, which ask with a mark
at random times between boundaries. In ``trn_take_in_hold`` control takes
every boundary, also inside a group's hold, so takes arrive while a full
buffer from before the boundary waits on the hold.

PE float
~~~~~~~~

Scalars of the update whose range the block exponent does not bound are held
as a PE float ``(m, x)`` of value ``m 2^x``, with m zero or in ``[2^17, 2^18)``
(``PF_M_W`` = 18 bits) and x a signed exponent of ``PFX_W`` bits (``PF_E_W``
bits for a q in the state store). All operations truncate.

- ``pf(a)`` for an integer a > 0: with b the bit length of a, ``m = a >>
  (b - 18)`` and ``x = b - 18`` (a left shift when b < 18). ``pf(0) = (0, 0)``.
- ``mul(A, B)``: with ``P = A.m B.m``, ``(P >> 18, A.x + B.x + 18)`` when ``P
  >= 2^35``, else ``(P >> 17, A.x + B.x + 17)``. A zero operand gives zero.
- ``add(A, B)`` for A.x >= B.x: ``S = A.m + (B.m >> (A.x - B.x))``, then ``(S
  >> 1, A.x + 1)`` when ``S >= 2^18``, else ``(S, A.x)``. A shift of 18 or more
  gives zero.
- ``rcp(A)`` for A.m != 0: ``Q = floor(2^35 / A.m)``; ``(2^17, -34 - A.x)``
  when ``Q = 2^18``, else ``(Q, -35 - A.x)``. The RTL forms Q from a table seed
  and Newton steps and corrects the last bit, so the result is exact (see
  below).
- ``sh(A, s) = (A.m, A.x + s)``.
- ``int(A)`` rounds to an integer: ``A.m << A.x`` when A.x >= 0, else
  ``rnd(A.m, -A.x)``.

Every PE has its own reciprocal unit, ``ib_sgr_rcp``, which takes one
operand a clock and answers seven clocks later. With ``f = m 2^-18``:

- A 64-entry table, indexed by the six mantissa bits below the leading one,
  gives a 9-bit seed y0 of 1/f and its square.
- The first Newton step, ``y1 = 2 y0 - f y0^2``, uses the top 14 bits of m.
- The second step, ``y2 = y1 + y1 (1 - f y1)``, uses all of m.
- ``floor(2^17 y2)`` is then at most one short of Q, and one remainder test
  adds the missing unit when ``(Q + 1) m <= 2^35``.

Every step truncates, so y2 never exceeds 1/f. The test ``rcp_exhaustive``
(``make test``) checks all 2^17 mantissas against the division.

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
the row weight ``w = (2^17, -17)``, which is 1/g. Visit j = 0 .. N-1 reads d_j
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
announces the visit to the destination two clocks later. The reservation
leaves the PE through a register and reaches the destination's room a clock
after the decision. Every queue has a single producer in a mode, so the
producer adds its own pending reservation to the room it asks for, and the
schedule is the same as with an immediate reservation. The PE also works
from registered copies of the solver's hold and phase, which change only
while the array is empty. Every PE output therefore depends only on
registers of its own PE, and no path runs from one PE through another.
The first x' of a visit enters the next queue two clocks after the head, and
the next visit pops it in the clock after, so a row advances three clocks per
visit. The forward queue of PE i holds 16 - i elements and the backward queue
i + 1, which is one visit of the longest mode. Each queue also keeps the row tags of
its announced visits.

A chain keeps up to eight rows in flight in a row table, indexed by row tag,
with the bin, L, linv, the shift and exponent from the store, and the current
row weight w. Visit j writes w for visit j + 1 eight clocks after its head, and
visit j + 1 reads it six clocks after its own head, so the w recurrence never
holds up the stream. The gain is ready 29 clocks after the head, so each x'
and the u it was formed with wait in a 27-stage delay line. d and q are written 24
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
The bins on offer that are idle are registered in the clock the offer
arrives and searched in the next, and the choice is checked again at the
take. Takes of a chain are at least N + 2 clocks apart, which covers the
extra clock.
A bin has a busy flag, set at admission and cleared when the row's last state
write lands, and only idle bins are admitted. A row's generation selects the
mode (N, K). Once the first frame of a new mode has reached the decimator and
every row of the old mode that was in a training buffer or in flight has
retired or been dropped, the store sweeps and takes the new mode's N and K. This happens whether or not the new
mode trains a row, so a mode with ``CTRL.TRAIN_EN`` clear or TRAIN = 0 still
reads as swept in its own layout. Rows of the new mode, refreshes, scan groups
and state dumps take the array only after the sweep.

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
+-256 when an element is more than 256 times the pivot element. That error
decays as lambda^t, and the tests start every bin with N identity rows to stay
clear of it. At LAMBDA = 0x8000 the memory is about two rows, so a factor with
N > 2 is close to singular and u leaves its range on random rows. The bound is
checked only at N = 2 there, where the trace agreed to 1.1e-5.


Weight solver
~~~~~~~~~~~~~

The weight solver turns the trained factor of every bin into the weights of
every beam in the solve set. It runs on the training array while training
is held: the PEs that update the factor also load it, solve it and normalize
the result. ``ib_slv`` is the sequencer. It holds the array, walks the bins
and beams, asks the steering generator for a, and hands the weights to the
weight store. The stored state is only read, so training goes on from the
same factor after the refresh.

For bin k we write T for its stored trace, e for its exponent, d_j, q_j and
u_ji for its stored factor, and N for the element count of the mode. A
refresh solves every bin ``k < K`` for every beam of the solve set, with EPS
and S_FLOOR sampled at the start.

Loading
^^^^^^^

The loading is ``s_k = max(eps T / N, s_floor 2^-e)`` in the bin's scaled
units. It is formed in PE floats, and 1/N comes from the reciprocal unit:

- ``rn = rcp(pf(N))``, once per refresh.
- ``sl = sh(mul(mul(pf(T), pf(EPS)), rn), -16)``, or zero when T or EPS is 0.
- ``sf = sh(pf(S_FLOOR), -e)``, or zero when S_FLOOR is 0.
- ``s_k`` is the larger of sl and sf, compared by exponent and then by
  mantissa, with zero the smallest. Both are kept in the internal exponent
  width, so nothing saturates here.

The loading is added to a working copy of the factor as N sparse rows
``x = X_LOAD e_n``, n = N-1 down to 0 in that order, with ``X_LOAD = 2^16``
(real, imaginary part zero). Each is an ordinary SGR row, steps 1 to 8 of
"SGR update", with these parameters:

- no shift and no exponent, ``s = 0`` and ``e = 0``, so the row works in the
  bin's scaled units;
- no forgetting, ``L = 2^16``, so ``lam(v) = v`` and ``linv = (2^17, -17)``;
- the entry weight ``w0 = sh(rcp(s_k), 32)``, which is ``1/g`` for ``g |X_LOAD|^2
  = s_k``. w0 is not tested against 2^PF_W_INF at entry; step 7 applies
  to the weights the visits form as in training. When s_k is zero the row
  enters absorbed, so it copies the factor unchanged.

Row n reads the working copy written by row n + 1, and row N-1, the first,
reads the stored state. The visits j < n of row n see ``x_j = 0`` and write
back what they read, so they may be skipped once row N-1 has copied the bin.

The order matters in fixed point. A loading row that meets a zero pivot
after its own is absorbed there and sets ``u_ji = x'_i / x'_j``, which can
leave the +-256 range of u in a bin with fewer rows than N. Loading from the
last pivot down, every pivot after row n's own has been loaded already, so a
loading row can only be absorbed at its own pivot, where it sets u to zero.

After its pivot, loading row n carries ``X_LOAD`` times row n of U^-1. In a
bin with fewer rows than N those entries can reach far beyond the range of
u, because the trained u entries are ratios of a few samples. We therefore
put ``X_LOAD = 2^16`` (0.25) ten bits below the top of the 27-bit stream,
which carries entries of U^-1 up to 1024. The first product
``rnd(2^16 u_ni, SGR_U_FRAC)`` rounds u to 2^-16, which costs no measurable
weight error. The weight 2^-32 s_k keeps the gain term
``c = int(mul(gam, pf(2^32)))`` equal to s_k up to the reciprocal and
truncation errors.

Forward solve
^^^^^^^^^^^^^

For beam b the steering vector a of bin k arrives as ``ib_stg_t`` parts of
``STG_W`` bits with LSB 2^-16. It enters as a frozen row: the stream is
``x_n = (4 re(a_n), 4 im(a_n))`` sign-extended to ``SGR_X_W`` bits, and a is
not conjugated. Visit j = 0 .. N-1 reads q_j and u_ji of the working copy
and writes nothing:

1. ``z_j`` is the stream head ``x_j``.
2. ``x'_i = sat(x_i - rnd(x_j u_ji, SGR_U_FRAC), SGR_X_W)`` for i > j, as in
   step 8 of the update.
3. ``p_j = re(z_j)^2 + im(z_j)^2``, exact.
4. ``t_j = mul(pf(p_j), q_j)``, or zero when p_j or q_j is zero.
5. ``s = add(s, t_j)``, with s zero before visit 0 and ``add(0, B) = B``,
   ``add(A, 0) = A``. The two operands are ordered by exponent as in step 7.
   s is never absorbed, whatever its size.

So z solves ``U^T z = a`` and ``s = sum_j |z_j|^2 / d_j`` in the bin's units,
which is ``2^e a^H R^-1 a``. Every z_j is kept in the working copy until the
backward solve has used it.

Backward solve and normalization
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Once s is complete, ``r = rcp(s)`` (zero when s is zero). The normalization
is folded into the right-hand side, so the backward solve works directly on
the scale of the weights. Visits run in reverse, j = N-1 down to 0, and the
stream grows by one element a visit, carrying ``v_{j+1} .. v_{N-1}`` into
visit j:

1. ``qr_j = mul(q_j, r)``, or zero when q_j or r is zero.
2. For each part of z_j, with ``P = part(z_j) qr_j.m`` exact and signed and
   ``t = qr_j.x + 38``: ``y = rnd(P, -t)`` for t < 0 and ``P << t``
   otherwise, then ``y_j = sat(y, SLV_V_W)``. A zero qr_j gives ``y_j = 0``.
3. ``A = y_j - sum_{i>j} rnd(conj(u_ji) v_i, SGR_U_FRAC)``, each complex
   product exact and rounded per part as in the forward stream, the sum exact.
4. ``v_j = sat(A, SLV_V_W)`` per part, appended to the stream.

``SLV_V_W = 27`` and ``SLV_V_FRAC = 20``, so v has LSB 2^-20 and a range of
+-64. This holds the MVDR weights of every loading that the registers accept.
The loaded covariance R + s I has s >= eps tr(R)/N, so its condition number is
at most N/eps + 1, and with |a_n| = 1 every weight obeys
``|w_n| <= 1/N + sqrt((1 - 1/N)/eps)``. At the smallest EPS of 0x0010
(eps = 2^-12) that is at most 62.03, reached at N = 16. The weight word of element n takes EXP as the smallest e from 0 to 11
for which both ``rnd(re(v_n), 3 + e)`` and ``rnd(im(v_n), 3 + e)`` lie in
[-8192, 8191], and those two values as re and im. Nothing saturates, because
e = 11 holds every v. Small weights keep an LSB of 2^-17, and the largest v
an LSB of 2^-6.

In exact arithmetic ``y = D^-1 z 2^38 / s`` in LSBs of 2^-20, v solves
``conj(U) v = y``, and w is ``R^-1 a / (a^H R^-1 a)``, so ``w^H a = 1``. The
shift 38 is the 2^-18 of the stream LSB taken twice, plus the 2^20 of v, less
the 2^36 of d.

Special bins
^^^^^^^^^^^^

- A swept or all-zero bin (T = 0, D = 0, U = I) has ``s_k = sf``. The loading
  makes ``d_j = int(mul(rcp(w0), pf(2^32)))``, close to s_k, and leaves U = I,
  so ``w = a/N`` up to rounding as long as ``s_k >= 1``.
- A bin with fewer rows than N has zero pivots in the stored factor. The
  loading row meets them as in training (d = 0 absorbs the row), so the
  working copy is full rank whenever ``s_k >= 1``, and its weights are those
  of the loaded covariance as long as no word of the solve clips. The ranges
  of ``doc/wordlength.rst`` (Ranges of the adaptive core) hold every such bin
  of the required scenes.
- When ``s_k < 1/2`` the loaded pivots can stay zero. A zero q_j drops its
  term from s and gives ``y_j = 0``, and s = 0 gives ``w = 0`` for the beam.

Solve rows on the array
^^^^^^^^^^^^^^^^^^^^^^^

The solver has no datapath of its own. Every step runs as a row through the
chains, and the row table records its kind:

- A loading row is a training row with ``L = 2^16``, no shift and exponent 0.
  The PE update is unchanged, and only its reads and writes are steered to
  the working copy.
- A forward row streams a through the visits with no state write. The row
  weight recurrence sums s, starting from zero and never absorbed, and each
  visit keeps its head z_j in the working copy.
- A backward row enters PE 0 with no element. A PE serves it with the other
  row of each side (jh from the forward queue, jl from the backward queue,
  and its single row at the middle of an odd N), so the stream retraces the
  training path in reverse visit order. Each
  element is passed on as it is popped, and its product with ``conj(u_ji)``
  is formed on the stream multiplier and summed. One more step appends v_j.
  The u words are read downwards, in stream order.

y_j is formed by a small unit beside each PE (``ib_sgr_pe_y``) from the q_j
and z_j the visit reads and r from the row table, five clocks after the head.
Its two products, ``q r`` and ``z (q r).m``, run on the kap and kx
multipliers of the PE's scalar path, which a backward visit does not use.
A backward visit with no element to pass appends ``v_j = y_j`` at once, so
in the backward phase every PE delays its output and its announces by
``BACK_DELAY`` = 4 clocks. The delay applies to all visits alike, so the
array switches the phase (``slv_sgr_back``) only when no row is in flight.
Three y and sum slots rotate over the visits of a PE, which covers the
longest overlap of two visits' lifetimes.

The backward queue of PE i holds ``max(i + 1, N_LIMIT - 1 - i)`` elements,
because the returning stream carries N - 1 - i of them. Every forward queue
holds six more elements than a visit, and that of PE 0 a second row, so a
producer can start its next visit before the consumer has popped the last
one. Training visits see the training depths through a clamp on the room, so
their schedule is the same as before. Forward and backward rows wait for an
idle bin but do not make it busy, so the rows of several beams of a bin run
together. Solve rows are admitted every N + 1 clocks at most.

Working copy
^^^^^^^^^^^^

Every PE keeps the working copy of the rows jl and jh it owns, for
``SLOTS_WC`` = 8 bins of each chain. Slot s holds the local bins b with
``b mod 8 = s``. Per PE the copy holds 16 ``ib_dq_t`` words, ``8 (ELEM_MAX -
1)`` = 120 ``ib_u_t`` words and ``2 x 8 x BEAM_MAX`` = 128 z words of 48 bits,
in three ``ib_ram_1r1w``. The u part is sized for N = 16, which trains up to
K = 64. The copy is not reset. Loading row N-1 of a bin writes every word the
later rows and solves of that bin read, so no read of stale data is possible.

Schedule
^^^^^^^^

A chain solves its own bins in groups of eight, both chains in step. Each
row is offered to both chains and the next once both have taken it. For a
group, ``ib_slv``:

1. offers loading row n of every bin of the group, for n = N-1 down to 0, so
   consecutive rows of a bin are eight takes apart and never wait for each
   other at N = 16;
2. offers the forward row of every (beam, bin), beams in increasing order,
   with a fetched from the steering generator into two row buffers per chain
   ahead of the offer;
3. forms ``r = rcp(s)`` as each forward row retires, then waits until the
   array is empty and raises the backward phase;
4. offers the backward row of every (beam, bin), and meanwhile forms s_k and
   w0 of the next group;
5. waits until the array is empty and lowers the backward phase.

``ib_slv`` keeps the sequence, and ``ib_slv_values`` the loading values and
the reciprocals. ``ib_slv_fetch`` supplies the row data, and ``ib_slv_out`` collects the
results and drives the store port. ``ib_slv_scan`` holds the job requests, the scan walk
and its credits. Weights leave through a queue of 256
entries per chain (``ib_slv_outq``), which holds what the port has not taken
by the end of a group's backward phase. The rest drains while the next group loads. A backward row is offered
only when both queues can take its N weights.

The offer (``slv_sgr_avail``), its row and its weight leave ``ib_slv`` from
registers, which are loaded from the next state of the walk, the fetch counts
and the scan credits. In every clock they equal a decode of that clock's
state, so the array admits rows at the same clocks as it would from a decode,
and ``ib_slv_chk`` compares the two in every clock. The weight queue room of
a backward row is the one term applied after the register, because
``ib_slv_out`` registers the room itself. To fill the row and weight
registers, ``ib_slv_values`` is read at the next slot and beam.

All reciprocals (1/N, w0 of every bin and r of every forward row) are formed
by the array's reciprocal unit, which serves the solver while the array is
held. The operand leaves the solver through a register, and the answer is
read ``RCP_LAT`` clocks later. The products of the loading term use two PE float multipliers in
``ib_slv``.

We measured 19,483 clocks from the start pulse to the last weight at N = 16,
K = 64 and M = 4, with the store taking a write every clock (``slv_time``,
``make test``). The registered solver outputs, the later loading value and
the two-clock bin choice of the array add 59 of them. The start came while
two training buffers were still to be trained, which took the first 1,482
clocks. Each of the four groups then takes about 4,430 clocks: 2,650 of loading, 690 of forward rows, 110 to
empty the array, 770 of backward rows and 210 to empty it again. The last
group's weights leave the port 170 clocks after its backward rows. The array
runs close to one row per N + 5 clocks a chain for loading and forward rows.
Entering a loading row at its pivot visit instead of streaming it through
the visits it leaves unchanged would halve the loading share. That is the
basis of the estimate of 9,500 clocks of array time, and it is not built.

Refresh sequence
^^^^^^^^^^^^^^^^

1. ``ctrl_slv_start`` samples the solve set, EPS and S_FLOOR. ``ib_slv``
   raises ``slv_ctrl_busy`` and ``slv_trn_hold``.
2. It waits until no buffer filled before the boundary holds rows
   (``trn_slv_early`` low) and the array is idle, then takes the array
   (``slv_sgr_hold``). From then on no training row is admitted.
3. It runs the schedule above for every group and writes every weight of the
   solve set through the solver port of the weight store, one a clock when
   ``wst_slv_wr_ready`` is high.
4. After the last accepted write it gives ``slv_wst_done`` with the solve set
   as the mask and ``slv_ctrl_done`` in the same clock, and releases the
   array. A solve set of zero skips straight to this step.

``ctrl_slv_abort`` stops the refresh: no further row is offered, a write on
the port is withdrawn in the next clock, the queues are emptied, and no done
is given. Rows in flight finish against the working copy. The hold and busy
fall once the array is empty. The checker bounds this at 400 clocks, and
``slv_abort`` measured 55. ``ctrl_dp_clear`` clears the solver and the array
at once. The stored state is never written while the solver holds the array.

The sequencer's progress is checked in ``formal/ib_refresh_fv.sv`` against an
abstract array and abstract neighbours. We let the environment stall as long
as these rules allow:

- a chain admits an offered row at its own pace (N + ``SOLVE_GAP`` clocks)
  within ``TAKE_GAP`` clocks once a row tag is free, and reads it as
  ``ib_sgr_adm`` does;
- rows retire in take order, at most ``RETIRE_GAP`` clocks apart while rows
  are in flight, and a backward row returns its N results before it retires;
- the weight store holds its ready low for less than ``READY_GAP`` clocks, the
  training drain ends within ``DRAIN_MAX`` clocks of the hold, steering
  answers come ``STG_LAT`` clocks after the request, and the scan unit
  returns each credit within ``CREDIT_GAP`` clocks.

The runs use N = 2, K = 16 and one beam in the reduced build, with
``TAKE_GAP`` 2, ``RETIRE_GAP`` 6, ``READY_GAP`` 2, ``DRAIN_MAX`` 4 and
``CREDIT_GAP`` 4. A walk state (loading, forward, backward, scan) must step
within 16 clocks, every other state must end within 48, and a busy solver
must see an event (a take, retire, result, write, scan result or credit,
steering request, loading value, reciprocal operand or state change) at least
every 12 clocks.

Once yosys has removed the logic that drives no property, the only data left
in the model is the r queue of ``ib_slv_values``. The newer refresh files cut
its words to free values, map the flops to single bits so that unused bits are
dropped, and run ABC's ``scorr`` ahead of the engine. The flops go from 925
bits to 465, and ``scorr`` leaves about 370 latches and 3,200 AND gates of
6,663. For the cover we let every neighbour answer at once, which shows that
the cut model still finishes a refresh at N = 2 and K = 16.

Depth-first bounds of a whole refresh did not finish here (320 and 400
clocks were undecided after 9 to 21 minutes with ``smtbmc`` and ``abc bmc3``,
and ``abc pdr`` on the unbounded gaps timed out), so the refresh and scan
bounds are now proved step by step. ``formal/ib_slv_step_fv.sv`` counts the
clocks of each step and proves its bound by k-induction, with invariants on
the harness counters, the solver's rows in flight against the array's, the
mode the solver sampled, the queues and the fixed pipelines. It takes the
array's retire gap in the form ``solve_retire_bmc72`` asserts (64 clocks).
The bounds, their sums and the rules they rest on are in
``doc/verification.rst``.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Result
   * - ``slv_gap_bmc48`` (``make formal-ci``)
     - Step, wait and event gaps with scans and refreshes started freely, at
       most one refresh per scan, ``RETIRE_GAP`` 6
     - Passes at depth 48 (8 minutes). That covers the drain, 1/N and the
       loading values of a first group and at most its first loading rows
   * - ``refresh_cover208`` (``make formal-ci``)
     - A refresh started in the first clock reaches done with N = 2, K = 16
       and the solve set full, on the cut model with the neighbours
       answering at once
     - Passes, reached at step 204 (5 minutes)
   * - ``slv_step_prove`` (``make formal-ci``)
     - Every step of a refresh within its bound, refreshes started freely
     - Passes by k-induction at depth 10
   * - ``slv_scan_step_prove`` (``make formal-ci``)
     - Every step of a refresh or a scan within its bound, scans and
       refreshes started freely
     - Passes by k-induction at depth 10
   * - ``slv_cover140`` (``make formal-known``)
     - A full refresh and a scan reach done
     - Undecided at step 54 after 7 minutes, a failure

Solver interfaces
^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Interface
     - Signals
     - Rules
   * - ctrl to slv
     - ``ctrl_slv_start``, ``ctrl_slv_beams``, ``ctrl_slv_abort``,
       ``ctrl_slv_eps``, ``ctrl_slv_floor``; ``slv_ctrl_busy``,
       ``slv_ctrl_done``
     - Start and abort are one-clock pulses. A start while busy is ignored.
       Done is a one-clock pulse after the last write was accepted.
   * - slv and trn
     - ``slv_trn_hold``, ``slv_trn_mark``; ``trn_slv_early``,
       ``trn_slv_gen_valid``, ``trn_slv_gen``
     - From the clock after the hold rises until the clock after it falls, no
       buffer filled at or after the last boundary or mark is offered. The
       mark is one clock, given with the rise of the hold for a scan group or
       a dump hold. Early is high while a buffer filled before it holds rows.
       The generation pair is the one the decimator gives the array. While
       the array is not held and it names another generation than the
       array's, the solver takes no job, because the array will start a
       change in the next clock.
   * - slv and sgr
     - ``slv_sgr_hold``, ``slv_sgr_back``, ``slv_sgr_avail``,
       ``slv_sgr_row``, ``slv_sgr_weight``, ``slv_sgr_rd_data``,
       ``slv_sgr_rcp_value``; ``sgr_slv_take``, ``sgr_slv_rd_en``,
       ``sgr_slv_retire*``, ``sgr_slv_result_*``, ``sgr_slv_rcp_value``,
       ``sgr_slv_n_elem``, ``sgr_slv_k_log2``
     - While held, the array takes its rows, row data and reciprocal operands
       from the solver instead of the training buffer. A take or a row read
       goes to the solver when the hold was high in the clock before it,
       which is the clock the row was admitted. The array admits no row in
       the clock the hold changes. Data of a row read
       returns ``TRN_RD_LAT`` clocks after the read, and a reciprocal
       ``RCP_LAT`` clocks after its operand. Results come out of PE 0, N
       elements a backward row, last element first.
   * - slv and tst
     - ``slv_tst_bin``; ``tst_slv_exp``, ``tst_slv_trace``
     - e and T of local bin b of both chains, the clock after the bin. A
       swept bin reads as zero.
   * - slv to stg
     - ``slv_stg_req_valid``, ``slv_stg_req``; ``stg_slv_valid``,
       ``stg_slv_a``
     - One request a clock, answered exactly ``STG_LAT`` clocks later. Chain
       c takes ``stg_slv_a[c]``, the element of bin 2 bin + c.
   * - slv to wst
     - ``slv_wst_wr_valid``, beam, bin, elem, data; ``wst_slv_wr_ready``;
       ``slv_wst_done``, ``slv_wst_done_mask``
     - A write is taken when valid and ready are both high; valid and its
       fields hold until then. Bin is the natural bin k.

The testbench ``dv/unit/slv`` runs ``ib_slv`` with ``ib_sgr`` and
``ib_tst``, a behavioural steering source and a store that takes a write on
a random 75 percent of clocks. It trains the array from ``dv/model/sgr.py``
frames, starts the refresh while the last frames still train, and checks
every weight against a float64 MVDR solve of the same stored factor with the
same loading (1 percent of the largest weight plus 2 LSB), and ``w^H a = 1``
within 0.05 dB for every bin.

.. list-table::
   :header-rows: 1

   * - Test
     - Mode
     - Worst ``|w^H a|``
     - Worst error
   * - ``slv_n4``
     - N = 4, K = 16, beams 0 and 1
     - 0.0007 dB
     - 1.0e-4 of the peak weight
   * - ``slv_n5``
     - N = 5, K = 32, beams 1, 4 and 6, three bins saturate
     - 0.0009 dB
     - 1.3e-4
   * - ``slv_n16``
     - N = 16, K = 64, beams 0 to 3
     - 0.0018 dB
     - 4.2e-4
   * - ``slv_zero``
     - N = 6, K = 16, untrained bins and bins with two rows
     - 0.0008 dB
     - 1.8e-4
   * - ``slv_abort``
     - N = 8, K = 32, an abort, then a refresh
     - 0.0012 dB
     - 2.1e-4
   * - ``slv_time``
     - N = 16, K = 64, beams 0 to 3, store ready every clock, 20,000 clock limit
     - 0.0023 dB
     - 4.2e-4

The tests ``slv_exact_n5``, ``slv_exact_n16`` and ``slv_exact_zero`` also
compare every weight with ``dv/model/slv.py``, and every weight agrees in all
three (N = 5, 16 and 6).

Steering generator
~~~~~~~~~~~~~~~~~~

``ib_stg`` holds the delay table and forms the steering value
``a_n(f_k) = exp(-j 2 pi f_k tau_n)`` with ``f_k / Fs = f_c / Fs + k_s / K``.
It takes one request a clock, naming a delay row, an element n and a local
bin b, and answers exactly ``STG_LAT`` = 8 clocks later with the values of
bins 2b (chain 0) and 2b + 1 (chain 1). The two bins share tau_n, so one
table read serves both. The solver is its only user today, and the scan
will use rows 8 and up the same way.

Delay table
^^^^^^^^^^^

The table holds ``DELAY_ROWS x ELEM_MAX`` entries of ``DELAY_W`` bits
(264 x 16 x 24 bits in the product build). Rows 0 to 7 are the beam sets and
rows 8 to 263 the scan directions. An entry is tau_n in input sample periods,
signed, with LSB 2^-16, so delays up to +-128 samples fit. Nothing in the
table is reset.

Eight entries share one 192-bit word. The scan-direction rows sit in an
``ib_ram_1r1w``, entry ``{row - 8, n}`` in word ``{row - 8, n} / 8`` at slot
``n mod 8``. Three 64-bit macro columns hold a word exactly, so the product
build takes 12 ``fakeregfile_128x64`` (512 words in four rows of three
macros). The beam-set rows are two flop arrays of 16 words (3,072 bits each):
the shadow, which only the host reads and writes, and the copy, which takes
the whole shadow in the clock of ``ctrl_stg_take`` (the refresh start) and
which the generator reads for beam-set rows. A refresh therefore steers from
the shadow as it stood at its start, and host writes to these rows never
meet the generator. The generator reads one RAM word or copy word per
request and picks its entry in the next clock.

``make synth-ib_stg SYN_UNITS=ib_stg`` gave 21,630 cells including the then
15 macros, a logic setup slack of 551 ps, an internal slack of 711 ps and a
hold slack of 11 ps, with the flow's default memory limit. These figures
predate the beam-set shadow and were not measured again.

The host reaches the table through the table port (TBL_SEL 4). An access is
taken in the clock t0 in which the request is first seen, and from t0 + 1 it
tries the read port. An access to a beam-set row reads the shadow and takes
it at t0 + 1 always. For a scan-direction row the generator owns the RAM read
port whenever it asks for such a row, so the access takes the first clock
without one. A read returns
its entry from the word. A write is a read-modify-write. It replaces its
entry in the word it has read and writes the word back two clocks later,
with the other seven entries as they were read.

.. list-table::
   :header-rows: 1

   * - Event
     - Clock, read port free at t0 + 1
     - Clock, port held j clocks (j = 1, 2)
   * - Read port taken
     - t0 + 1
     - t0 + 1 + j
   * - RAM write of a table write
     - t0 + 3
     - t0 + 3 + j
   * - Ack
     - t0 + 4
     - t0 + 4 + j

An access that finds the port held at t0 + 1, t0 + 2 and t0 + 3 is answered
with err at t0 + 6, and a write is then dropped. The answer therefore stays
inside the 8-clock limit of the table port. An access outside the table is
answered with err at t0 + 4, and a read then returns 0. A steering request
reads the old entry up to and including the clock of the RAM write and the
new one after it, and it never waits for the host. Control refuses every
scan-direction access while a refresh or scan runs and starts no refresh or
scan while a delay table access is in flight, so neither the wait nor the
refusal arises in normal use.

The tests ``stg_table`` and ``stg_rmw`` (``make test``) check the ack clock,
err and data of every access and the steering values around it against
these rules. ``stg_rmw`` writes every entry of six words in turn with the
word read back after each write, writes both entries of element pairs back
to back, and meets writes with steering reads of their own word in the
clocks t0 to t0 + 9, with the port held 0 to 3 clocks.

Bin frequency
^^^^^^^^^^^^^

The analysis bank centres bin k at +k Fs/K. The forward FFT uses
``e^(-j 2 pi k r / K)``, so a tone ``exp(+j 2 pi f n)`` lands in bin ``k = f K
mod K``, and the half swap of even frames changes only the frame phase. The
float64 chain of ``dv/model`` (``reference.analysis`` and ``forward``) agrees.
Bins K/2 to K - 1 therefore hold negative frequencies,
and k_s is k read as a signed number of k_log2 bits: k for k < K/2 and
k - K otherwise. Because K/2 is even, bins 2b and 2b + 1 always sit on the
same side, so k_s of the odd bin is that of the even bin plus one.

Arithmetic
^^^^^^^^^^

For a request with fields (row, elem, bin, k_log2), fc the ``FC_FS`` value in
force in the request's clock (signed, LSB 2^-24) and tau the table entry
(row, elem) as a signed integer, chain c computes:

1. ``k = (2 bin + c) mod K`` and k_s from k as above.
2. ``F = fc + k_s 2^(24 - k_log2)``, a signed integer of 33 bits with LSB
   2^-24. It is exact.
3. ``Phi = F tau mod 2^40``, the exact product reduced to the fraction of a
   turn, with LSB 2^-40 turn. Whole turns are dropped.
4. ``theta = floor((Phi + 2^15) / 2^16) mod 2^24``, the phase rounded half up
   to 24 bits of a turn.
5. ``q = theta[23:22]`` is the quadrant, ``i = theta[21:13]`` the table index
   and ``u = theta[12:0]`` the interpolation fraction.
6. ``vs = S[i] 2^13 + D[i] u`` and ``vc = S[511 - i] 2^13 + D[511 - i] (2^13
   - u)``, both exact, with LSB 2^-31. They approximate sine and cosine of
   ``(pi/2) (theta mod 2^22) / 2^22``.
7. ``ms = rnd(vs, 15)`` and ``mc = rnd(vc, 15)``, each from 0 to 2^16.
8. The value (re, im) is (mc, -ms) for q = 0, (-ms, -mc) for q = 1, (-mc, ms)
   for q = 2 and (ms, mc) for q = 3, as an ``ib_stg_t`` with LSB 2^-16.

The quarter-wave table is ``S[j] = round(2^18 sin(pi j / 1024))`` for j = 0 to
512, rounded to nearest, and ``D[j] = S[j + 1] - S[j]`` for j = 0 to 511. No
entry lies within 0.0009 of a rounding tie, so float64 gives the same table.
The table ``ib_stg_table`` holds S[j] (18 bits, at most 262,143) and D[j] (10
bits, 1 to 805) for j = 0 to 511 and is generated by ``dv/gen/stg_table.py``.
Each output bit is written as the index ranges in which it is 1, so synthesis
builds logic. A case table of the same values is read by Yosys as a
14,336-bit ROM, which the flow's 4,096-bit memory limit refuses.
The cosine reads the table backwards from index 511 - i with the fraction
2^13 - u, which reaches S[512] = 2^18 through D[511] when u = 0, so the
table needs no entry for 1.0.

Accuracy
^^^^^^^^

We sized the table so that the error before the final rounding stays below
a quarter of an output LSB. With 512 entries of 18 bits it is at most 0.20
LSB: 0.19 for the interpolation and table rounding and 0.012 for the 24-bit
phase. A table of 256 entries leaves 0.33 LSB even with 20-bit entries, and
1,024 entries would gain less than 0.1 LSB for twice the ROM.

The bounds below hold for every request. The phase bound is the largest
error over all 2^24 values of theta plus half an LSB of the phase rounding
(2 pi 2^-25 rad). The magnitude depends on theta alone. Exactly rounded
values of exp at LSB 2^-16 would reach 1.08e-5 on both counts.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound
     - Measured
   * - Phase error, ``|arg(a conj(a_exact))|``
     - 1.27e-5 rad
     - 1.19e-5 rad
   * - Magnitude error, ``||a| - 1|``
     - 1.39e-5
     - 1.32e-5

The test ``stg_accuracy`` (``make test``) measured these figures. It
compares both chains of 22,512 requests with float64 values of the exact
phase, over random delays, every K, both signs of k_s and the whole FC_FS
range, and adds a sweep of theta around every quadrant edge. It fails above
the bounds.

Pipeline
^^^^^^^^

Request clock t0 reads the table word and adds the bin term to fc, and
t0 + 1 picks the entry from the word. The product is split at bit 16 of both
operands into four partial products (16 x 16, 16 x 8, 17 x 16 and 8 x 8,
each truncated to the bits below 2^40), formed in t0 + 2 from the registered
entry. Both chains' phases are summed in
t0 + 3 from the same partial products, chain 1 adding ``tau 2^(24 -
k_log2)``. The table is read in t0 + 4, the fraction products formed in t0
+ 5, rounded in t0 + 6 and signed in t0 + 7, and ``stg_slv_valid`` rises in
t0 + 8. The pipeline never stalls and has no state but its valid flags.

.. list-table::
   :header-rows: 1

   * - Interface
     - Signals
     - Rules
   * - ctrl to stg
     - ``ctrl_stg_fc_fs``; ``ctrl_tbl_req``, ``stg_ctrl_tbl_rsp``
     - f_c/Fs is sampled with each request. Table accesses as above.
   * - slv to stg
     - ``slv_stg_req_valid``, ``slv_stg_req``; ``stg_slv_valid``,
       ``stg_slv_a``
     - Request rows below ``DELAY_ROWS``, k_log2 of a legal mode and bin below
       K/2. ``stg_slv_a[c]`` is element elem of bin 2 bin + c.


AXI4 writer
-----------

``ib_axw`` is the block's only AXI4 master. It writes one job at a time (a
scan result, a weight dump or a state dump) to memory. A job is a start
address and a length in 128-bit beats, and its source streams the beats in
address order. The writer cuts the job into INCR bursts and offers a burst
only once it holds every beat of that burst, so a burst on the bus never
waits on the source and can always complete.

Bursts follow these rules:

- A burst covers the beats of the job that fall in one aligned 16-beat
  (256-byte) chunk. A job that starts or ends inside a chunk gets a shorter
  first or last burst, and every other burst has 16 beats. 16 beats divide
  4 KB, so no burst crosses a 4 KB boundary.
- Every beat is written whole (AWSIZE 16 bytes, WSTRB all ones), with AWID 0,
  AWCACHE 0011, AWPROT 000 and AWLOCK 0.
- The W beats of a burst can go out before its address is accepted, as AXI4
  allows, but never before AWVALID of that burst is raised. W and B follow
  the address order because there is one ID.

The source writes into a buffer of 32 beats of 128 bits (one ``ib_ram_1r1w``,
4,096 bits), which is two bursts. One burst of buffer would be enough for
correctness, but then a burst could only be filled after the previous one had
drained and W would idle between bursts. Two prefetch entries sit between the
RAM and the W port. The read decision counts the beat that leaves the port in
the same clock, which keeps W at one beat a clock with only two entries.

At most ``AXW_OUTSTANDING`` = 4 bursts are outstanding, counted from the clock
AWVALID rises to the clock the response is taken. We size it for a memory that
answers within 40 clocks (83 ns) of a burst's last beat. The three bursts
behind it take 48 clocks to send, so at that latency W never waits for a
response. A slower memory costs rate but nothing else.

The job length field is ``AXW_LEN_W`` bits wide and a job holds up to
``AXW_BEATS_MAX`` beats. That is the larger of a state dump, one beat per state
entry and one more per bin (at most 8,768 beats in a legal mode, sized as
8,832), and a scan of 256 directions by 128 bins of binary32
(8,192 beats). A job of zero beats completes in the clock after it is taken.
The job must not run past the top of the 32-bit address space.

Errors and clears
~~~~~~~~~~~~~~~~~

An error response (SLVERR or DECERR) fails the job. From the clock in which
the response is taken no further burst of the job is offered. Bursts already
offered still send all their beats and their responses are collected. The
writer goes on taking the source's beats and drops them, so the source always
runs to its last beat. The job then completes with ``axw_job_error`` set.
Every error response also sets the sticky ``axw_ctrl_error`` and gives a
one-clock ``axw_ctrl_error_irq`` in the next clock. A response with no burst
outstanding is ignored.

``ctrl_axw_clear`` drops the job. From the clock in which the clear is seen no
burst is offered, and from the next clock no beat is taken. A job taken in a
clock with the clear high is dropped at once, because the ready outputs come
from flops and do not look at the clear. Bursts already offered finish their
beats and responses, and then ``axw_ctrl_idle`` rises. The dropped job
gives no completion. The clear can be a level or a single clock, because the
drop is held until the last response. Control holds it from the start of a
soft reset until it sees ``axw_ctrl_idle``, and clears the source after that,
so the interconnect never sees a cut burst. Once the writer is idle, a job
request that is valid in the first clock without the clear is taken in that
clock.

While rst_n is low and for the two synchronizer clocks after it, awvalid and
wvalid are low and bready is low. The ports open in the clock after the
writer leaves reset, so a job request that is valid in the first clock is
taken in the second. A reset in the middle of a burst cuts it, so the
interconnect must be reset with the block.

.. list-table:: Writer interfaces
   :header-rows: 1

   * - Interface
     - Signals
     - Rules
   * - source to axw, request
     - ``job_axw_req_valid``, ``axw_job_req_ready``, ``job_axw_req``
       (``ib_axw_job_t``: beat address bits 31:4, beats)
     - Taken when valid and ready are high. Valid and the fields hold until
       then. Ready is low while a job is active and in the first clock after
       reset, so a new job is taken in the clock after the previous
       completion.
   * - source to axw, data
     - ``job_axw_data_valid``, ``axw_job_data_ready``, ``job_axw_data``
     - Exactly the job's beats in address order, byte 0 in bits 7:0. Valid
       and data hold until ready.
   * - axw to source
     - ``axw_job_done``, ``axw_job_error``
     - One clock, once every beat is taken and every response is in. Error
       is valid with done.
   * - ctrl to axw
     - ``ctrl_axw_clear``, ``ctrl_axw_error_clear``
     - Clear as above. Error clear resets the sticky flag. An error response
       in the same clock wins.
   * - axw to ctrl
     - ``axw_ctrl_idle``, ``axw_ctrl_error``, ``axw_ctrl_error_irq``
     - Idle is high with no job and nothing outstanding.

The unit testbench (``dv/unit/axw``) drives the writer against a memory model
with random AWREADY, WREADY and response delays on fixed seeds. It checks
every beat written against the job's data, every address against the job's
range and every burst against the rules above, and the bound checker
``ib_axw_chk`` holds the handshake, burst, outstanding and buffer invariants.
The rate figures come from ``axw_rate`` (``make test``) with AWREADY and WREADY
always high and a fixed response latency.

.. list-table:: Write rate
   :header-rows: 1

   * - Response latency (clocks after the last beat)
     - Job
     - Beats per clock
     - Bursts in flight at most
   * - 1
     - 4,096 beats, aligned
     - 1.000
     - 2
   * - 40
     - 4,096 beats, aligned
     - 1.000
     - 4
   * - 40
     - 4,091 beats, unaligned start
     - 0.999
     - 4
   * - 100
     - 4,096 beats, aligned
     - 0.537
     - 4

At the top the writer takes its jobs from the arbiter in ``ib_dmp``, and its
clear is control's ``ctrl_job_clear`` (section Dumps and the writer's
arbiter).


Spectrum scan
-------------

The scan is a job of the weight solver. ``ib_slv`` runs it group by group on
the same loaded working copies as a refresh, with the directions' steering
vectors (delay rows 8 and up) in place of the beams and the forward solve
only. Each forward row retires with s, and the reciprocal path that gives a
refresh its r = 1/s hands r, the bin's block exponent and the row's tags to
``ib_scn``, which forms P = r 2^e_k in binary32, sums bins when asked and
feeds the AXI4 writer. ``ib_dmp`` holds the two dump sources and the arbiter
of the writer's job port. Control starts the jobs and owns the rules of
``interface.rst`` (Spectrum scan, Dumps).

Solver jobs
~~~~~~~~~~~

The solver runs three kinds of job on the array: a refresh, a scan and a
hold for the state dump. A refresh goes first. It is latched when it arrives
and starts once a running scan has stopped at its next step, or once a held
array has been released. A scan asks for the array group by group, like a
refresh, through the training hold. Between groups it drops the hold, so the
frames that waited get issued before the next group's hold takes effect.

Scan rows carry the direction in the row's beam field modulo 8 and the local
bin in the offer, as refresh rows do. A scan step (direction, slot) is
offered only when the scan unit has granted room for both chains' results.
The solver keeps a credit counter, loaded with ``SCN_CREDITS`` at the start
of a scan, takes two credits when a step is offered to both chains and gets
one back for every ``scn_slv_credit`` pulse.

.. list-table:: Solver scan and hold ports
   :header-rows: 1

   * - Signal
     - Rules
   * - ``ctrl_slv_scan_start``, ``ctrl_slv_scan_last_dir``
     - One-clock start of a scan from group 0 and direction 0. Given only
       while ``slv_ctrl_scan_busy`` is low.
   * - ``slv_ctrl_scan_busy``
     - High from the start until the last result has been handed over, or
       after an abort until the array is empty.
   * - ``slv_ctrl_scan_done``
     - One clock when the last result of the last group has been handed over.
   * - ``ctrl_slv_scan_stop``
     - One clock. The scan offers no further step and ends as after an abort,
       without done. Control gives it when the scan unit reports a failed
       job.
   * - ``ctrl_slv_hold``, ``slv_ctrl_held``
     - Level request of the state dump. Held rises once the array is empty,
       no training frame waits that was selected before the request and no
       refresh is latched, and stays high until the request falls.
   * - ``ctrl_slv_abort``
     - As before, and it also aborts a scan and a hold.
   * - ``slv_scn_valid``, ``slv_scn_res`` (``ib_scn_res_t``)
     - One scan result a clock at most: global bin, direction, r, the zero
       flag of s and e_k.
   * - ``scn_slv_credit``
     - One clock per result the scan unit has freed.

Scan groups in the solver
^^^^^^^^^^^^^^^^^^^^^^^^^

A scan group runs through the refresh sequence up to the loading rows and
then offers forward rows only:

1. It raises ``slv_trn_hold`` with a one-clock ``slv_trn_mark`` and takes the
   array once ``trn_slv_early`` is low and the array is idle. Early is read
   only from the fourth clock after the mark, because the decimator may
   register the mark.
2. It forms 1/N and the loading values of its 16 bins. The e_k read for a
   bin is kept with its w0 and goes out with every result of the bin.
3. It offers the loading rows as a refresh does.
4. It offers the steps (d, slot) for d = 0 to D - 1 and slot 0 to 7, with
   delay row ``BEAM_MAX + d`` and ``d mod BEAM_MAX`` in the beam field. A
   step is offered once its steering values are in and two credits are
   left.
5. The s of every forward row goes through the r queue and the reciprocal
   unit as in a refresh, and the result leaves the clock after the answer.
   The group ends once the array is empty, the r queues and the reciprocal
   unit are idle and the last result has left. Both holds then fall for at
   least one clock.

A retire names its direction modulo ``BEAM_MAX``. A chain has at most eight
rows in flight and a direction has eight steps, so the rows of a chain in
flight span two directions at most, and the solver takes the latest
direction taken by that chain that matches.

A refresh that arrives during a group is latched. The group completes the
step on offer, because a chain may already have taken it, offers no further
step and waits for its rows and results as at its end. The array hold then
falls while the training hold stays up, so the refresh drains the frames
that waited and runs as usual. The scan walk keeps the next step, and after
the refresh's done the group is drained, loaded again and resumes there. A
refresh that arrives while the group drains, forms its values or loads
stops it at once, and the loading is repeated later.

A hold goes ahead of the next group but never interrupts one. A stop or an
abort ends the offers at once, and the solver waits for the rows in flight,
whose results are still handed over. An abort also blocks the hold request
until it falls, so a level left high does not take the array again. The
credit counter saturates at ``SCN_CREDITS``, so a credit that comes back
after the next start cannot overfill it.

The testbench ``dv/unit/slv`` runs scans on the array and state store of the
refresh tests. It compares every result with the forward solve and
reciprocal of ``dv/model/slv.py`` on the same trained state, checks that
each (direction, bin) is handed over exactly once, and frees results at
random with stalls of up to 200 clocks, failing if more than
``SCN_CREDITS`` are held. Every result of every test below agreed.

.. list-table:: Scan tests (``make test``)
   :header-rows: 1

   * - Test
     - Mode and scan
     - Result
   * - ``slv_scan_time_n16``
     - N = 16, K = 64, D = 256, every result freed in the next clock
     - 188,814 clocks from the start to done, 16,384 results
   * - ``slv_scan_time_n4``
     - N = 4, K = 16, D = 181, as above
     - 14,230 clocks, 2,896 results
   * - ``slv_scan_n5``
     - N = 5, K = 32, D = 20
     - 640 results
   * - ``slv_scan_refresh``
     - N = 8, K = 32, three scans of D = 24 with four refreshes arriving
       while a group loads and among its steps
     - 2,304 results, and every refresh weight equal to the model's
   * - ``slv_scan_hold``
     - N = 4, K = 32, D = 40, holds while idle, during a group with a
       refresh asked for while held, and during the last group
     - 1,280 results, no row while held
   * - ``slv_scan_stop``
     - N = 6, K = 16, D = 60, a stop and an abort mid-scan, then a full
       scan and a refresh
     - array released 63 and 58 clocks after the stop and the abort

A group costs its loading plus about N + 6 clocks per step, the row pacing
of the array. At N = 16 each of the four groups takes about 47,200 clocks,
of which 2,650 are loading.

Scan unit
~~~~~~~~~

``ib_scn`` converts each result to binary32 as ``interface.rst`` states and
keeps up to ``SCN_CREDITS`` = 32 results, two directions of a group, until
their beats or sums are formed. Results are registered on entry and
converted in the next clock, where they are written to a buffer of four
8 x 32-bit ``ib_ram_1r1w`` lanes. The slot of a result is its side and its
bin mod 16, and the lane is the bin mod 4, so one read of every lane gives a
beat.

The side of a direction is its place g D + d in scan order, mod 2. The
solver offers steps in scan order with at most 32 results not yet freed,
and the unit frees results in scan order, so a result always finds its slot
free. At odd D the side of a direction changes from one group to the next,
and the unit counts 16 D results a group to follow it.

With SUM_BINS = 0 the unit asks for a group's job once the first beat of the
group is complete, so the writer is not held while the solver loads the
group. It then reads the beats in direction order as their four words
arrive. One output register paces the beats at one every two clocks. The
next group's job is asked for after the writer's done.

With SUM_BINS = 1 the results go one at a time, in scan order, through a
three-stage adder (align, add, round and pack) whose operands are +0,
positive normals or +Inf. The first bin of a direction adds to +0 in group 0 and to the
stored sum in later groups, except at D = 1, where the running sum is still
at the adder output. Every other addition takes the previous sum from the
adder output and waits three clocks for it. The unit therefore takes one
result every three clocks. That is more than the solver gives (two results
every N + 2 clocks) except at N = 2 and 3, where the credits slow the solver
down. The last bin of a direction writes its sum to a 256 x 32-bit
``ib_ram_1r1w``. Once the last addition is stored, the unit asks for the
sums' job and reads one sum a clock, four to a beat, which takes five clocks
a beat (320 clocks at D = 256).

The unit gives a credit back for every result it frees (four for a beat,
one for an addition) and for every result it drops while idle, one pulse a
clock from a counter. Busy stays high until the last credit owed is out, so
no credit of one scan can reach the solver after the next start. After a
job fails or a clear, the results still in the buffer are dropped without
their credits, because the solver is stopped or aborted at the same time
and reloads its credits at its next start.

.. list-table:: Scan unit ports
   :header-rows: 1

   * - Signal
     - Rules
   * - ``ctrl_scn_start``, ``ctrl_scn_cfg`` (``ib_scn_cfg_t``)
     - One-clock start with K, D - 1, SUM_BINS and the base beat address.
       Given only while busy is low, and never in a clock with a result.
   * - ``scn_ctrl_busy``, ``scn_ctrl_done``, ``scn_ctrl_error``
     - Busy from the start until the last job is complete and every credit
       owed has been given back. Done is one clock, the clock after the
       writer's done of the last job, or of a failed job with error set.
   * - ``ctrl_job_clear``, ``ctrl_dp_clear``
     - Either drops the scan and its job at once, without done. While idle
       the unit drops every result it receives and returns its credit.
   * - ``scn_dmp_*``, ``dmp_scn_*``
     - A writer job port with the rules of ``ib_axw`` (section AXI4 writer),
       through the arbiter in ``ib_dmp``.

The unit testbench (``dv/unit/scn``) drives results in random legal orders
from a solver model that keeps the credits, with random writer backpressure
and done delays from a job-port model. Every job and beat is checked against
``dv/model/scan.py``, and the bound checker ``ib_scn_chk`` holds the
handshakes, the credit balance and the buffer rules.

.. list-table:: Scan unit tests (``make test``)
   :header-rows: 1

   * - Test
     - Scans
   * - ``scn_bins_d1``, ``scn_bins_d4``, ``scn_bins_d181``, ``scn_bins_d256``
     - SUM_BINS = 0 at D = 1, 4, 181 and 256, K = 16 to 128, results at every
       clamp edge and zero flags
   * - ``scn_bins_slow``
     - SUM_BINS = 0 with the writer ready one clock in ten
   * - ``scn_sum_d1``, ``scn_sum_d4``, ``scn_sum_d181``, ``scn_sum_d256``
     - SUM_BINS = 1 at the same D against numpy.float32 sums, with sums that
       round at ties, overflow to +Inf or take +0 and zero-flag results
   * - ``scn_clear``
     - Results while idle, clears in a group's job, among the additions, in
       the sums' job and at the start, then clean scans
   * - ``scn_error``
     - A failed job of each kind, then clean scans
   * - ``scn_reduced``
     - Both kinds and a failed job in the reduced build

Dumps and the writer's arbiter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ib_dmp`` takes a weight dump start from control once a refresh's commit
has taken effect. It watches the engine's reads of the weight store (the
address and the words ``wst_bwe_rd_data`` as the engine takes them, with the
beams' valid flags) and copies word w the first time the engine reads it
with room in the dump buffer, then word w + 1, so every word comes from the
weights in use. A state dump reads the state store entry by entry through its
table port, four words an entry, while the solver holds the array for it and
control refuses host state table accesses.

The arbiter gives the writer to one source at a time (scan, weight dump,
state dump) from its job request until its done, so a job never mixes with
another. ``ctrl_job_clear`` drops every source's job and the arbiter's grant
together with the writer's clear.

The weight dump holds one word (32 weights, eight beats) in flops. We take a
read's address and the valid flags of its slots' beams in the read clock, as
the engine does, and carry them ``WST_RD_LAT`` clocks to meet the data, so a
beam that is not valid dumps as zero exactly where the engine multiplies with
zero. The word is copied when its address is the next one due and the buffer
is empty or sends its last beat in that clock. The buffer then shifts down a
beat per take, so the job data comes straight from flops. With the writer
taking a beat a clock, every frame yields at least one word, because frames
start at least K/2 >= 8 clocks apart and a word drains in eight.

A state dump read is held through its ack and the port then rests a clock,
so with the store's answer after four clocks an entry takes 24 clocks. The
largest dump (8,832 beats) therefore takes about 212,000 clocks (0.44 ms),
counted from the handshake rather than measured. A beat is held in one
128-bit register, and the next entry is read once it has been taken.

We keep every path from an input of ``ib_dmp`` to an output behind a flop:

- Control's table request and the store's answer to control pass a flop
  each, so a host state table access is answered six clocks after control's
  request instead of four. A control access already forwarded when a dump
  starts is answered before the dump's first read.
- A read cut by ``ctrl_job_clear`` still runs to its ack, which is dropped.
  ``dmp_ctrl_sdump_busy`` stays high until then and the port stays with the
  dump, so no stale ack reaches control. Control lowers the hold in the clock
  in which it raises the clear, so the store can answer this read after the
  array has been given back, at most four clocks after the clear. Control
  keeps refusing host state table accesses until then.
- The owner's job request is copied into a register and offered to the
  writer from there. Scan beats pass a two-beat queue, which keeps one beat a
  clock. The dump sources already hold their beats in flops.
- Done and error reach the owner one clock after the writer's done. A done
  in the clock of a clear belongs to a dropped job and is not passed on.

Waiting sources are served in turn, starting after the source of the last
job.

.. list-table:: Dump and arbiter ports
   :header-rows: 1

   * - Signal
     - Rules
   * - ``ctrl_dmp_wdump_start``, ``ctrl_dmp_wdump_base``, ``ctrl_dmp_mode``
     - One clock, given only while ``dmp_ctrl_wdump_busy`` is low. N, K and
       M of the mode size the job. Reads in the start clock are not used.
   * - ``ctrl_dmp_sdump_start``, ``ctrl_dmp_sdump_base``
     - One clock, given only while ``dmp_ctrl_sdump_busy`` is low and
       ``slv_ctrl_held`` is high. N and K of ``ctrl_dmp_mode`` size the job.
   * - ``dmp_ctrl_wdump_busy``, ``dmp_ctrl_sdump_busy``
     - High from the clock after the start through the clock of the done.
       After a clear the state dump stays busy until its table read in
       flight is answered.
   * - ``dmp_ctrl_wdump_done``, ``dmp_ctrl_sdump_done``,
       ``dmp_ctrl_dump_error``
     - One clock each. Error is valid with either done and set when the
       writer failed the job.
   * - ``ctrl_tbl_req``, ``dmp_ctrl_tbl_rsp``, ``dmp_tst_tbl_req``,
       ``tst_dmp_tbl_rsp``
     - Control's accesses and the answers pass one flop each while no dump
       holds the port. A dump read never gets err, which the checker asserts.
   * - ``scn_dmp_*``, ``dmp_scn_*``
     - The ``ib_axw`` job port rules. The request is taken by the arbiter,
       before the writer sees it.
   * - ``job_axw_*``, ``axw_job_*``
     - The ``ib_axw`` job port, one job at a time.
   * - ``ctrl_job_clear``
     - Drops both dumps, the grant, the copied request and the queued scan
       beats in the clock it is seen.

The unit testbench (``dv/unit/dmp``) runs the dumps against a weight store
model whose beams flip bank and valid flag at random between frames, a state
store model that answers after 1 to 7 clocks, a writer model with random
backpressure and failed jobs, and a scan source. It checks every dumped word
against an engine read after the start, in word order, and every state beat
against the table contents, with clears at random points in ``dmp_clear``.
The bound checker ``ib_dmp_chk`` holds the job port handshakes, one owner per
job, the beat count of every job and the table port rules.

