Interface specification
=======================

This is what is seen at the ports and registers of ``ib_top``. The arithmetic
of the path is in ``architecture.rst``. Where two requests can meet on one
address or resource the outcome is given here.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - clk
     - in
     - 1
     - The only clock, near 480 MHz.
   * - rst_n
     - in
     - 1
     - Asynchronous active-low reset, released inside through a two-flop
       synchronizer.
   * - apb_psel, apb_penable, apb_pwrite
     - in
     - 1
     - APB4 slave control.
   * - apb_paddr
     - in
     - 16
     - Byte address; bits 1:0 are ignored.
   * - apb_pwdata, apb_prdata
     - in, out
     - 32
     - Write and read data.
   * - apb_pstrb
     - in
     - 4
     - Byte strobes.
   * - apb_pprot
     - in
     - 3
     - Ignored.
   * - apb_pready, apb_pslverr
     - out
     - 1
     - Wait and error.
   * - rx_tvalid, rx_tready, rx_tuser
     - in, out, in
     - 4 x 1
     - Input lanes 0 to 3. tuser is the frame sync.
   * - rx_tdata
     - in
     - 4 x 32
     - I in bits 15:0, Q in bits 31:16, two's complement Q1.15.
   * - tx_tvalid, tx_tready, tx_tuser
     - out, in, out
     - 4 x 1
     - Output lanes 0 to 3. tuser marks the first sample of an output frame.
   * - tx_tdata
     - out
     - 4 x 64
     - Lane e: beam e in bits 31:0, beam e + 4 in bits 63:32, each I low and
       Q high, Q1.15.
   * - tx_tkeep
     - out
     - 4 x 8
     - Bytes 3:0 when beam e < M, bytes 7:4 when beam e + 4 < M.
   * - axi_aw*
     - out, in
     - AXI4
     - Write address: id 4 (0), addr 32 (16-byte aligned), len 8 (0 to 15),
       size 3 (4, 16 bytes), burst 2 (INCR), lock (0), cache 4 (0011), prot 3
       (000), valid, ready.
   * - axi_w*
     - out, in
     - AXI4
     - Write data: data 128, strb 16 (all ones), last, valid, ready.
   * - axi_b*
     - in, out
     - AXI4
     - Write response: id 4, resp 2, valid, ready. bid is not checked.
   * - irq
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set.

The AXI4 master writes scan results and dumps. Its rules are given under
AXI4 writer.

Modes
-----

.. list-table::
   :header-rows: 1

   * - Field
     - Range
     - Meaning
   * - N
     - 2 to 16
     - Elements.
   * - K_LOG2
     - 4 to 7
     - Bins K = 16, 32, 64 or 128.
   * - M
     - 1 to 8
     - Beams.
   * - P
     - 1 to 4096
     - Snapshot period: clocks between two samples of one element.
   * - R
     - 1 to 4096
     - Training decimation: one analysis frame in R trains the array.
   * - TRAIN
     - 0 or 1
     - Training enabled.

A mode is legal only if every rule below holds. The checker reports the lowest
failing code in ``MODE_STATUS.REASON``.

.. list-table:: Legality rules
   :header-rows: 1

   * - Code
     - Rule
     - Reason
   * - 1
     - 2 <= N <= 16
     - Field range.
   * - 2
     - 4 <= K_LOG2 <= 7
     - Field range.
   * - 3
     - 1 <= M <= 8
     - Field range.
   * - 4
     - 1 <= P <= 4096
     - Field range.
   * - 5
     - 1 <= R <= 4096
     - Field range.
   * - 6
     - P >= ceil(N/4)
     - One beat per lane per clock, one sample per element per clock.
   * - 7
     - 2 N M <= 32 P
     - The customer's rule 2 x (N/P) x M <= 32 for the 32 products a clock.
   * - 8
     - K N M <= 4096
     - Weights per bank.
   * - 9
     - TRAIN = 0 or K N (N+1) / 2 <= 8704
     - State store entries.
   * - 10
     - TRAIN = 0 or R P >= 2 ceil((N + 8) / 2)
     - The array issues a frame's rows before the next frame is selected; the
       row interval is ceil((N + 8)/2) clocks, 12 at N = 16.
   * - 11
     - No mode change in flight
     - A change is in flight from its commit until the egress has put out the
       first sample of the new mode.

Rule 6 caps the input at N/ceil(N/4) samples a clock: 4 when 4 divides N, N when
N < 4, and otherwise 2.5 at N = 5, 3 at N = 6, 3.5 at N = 7, 3.33 at N = 9 and
10, 3.67 at N = 11, 3.25 at N = 13, 3.5 at N = 14 and 3.75 at N = 15.

Ingress
-------

Element n rides lane ``n mod 4`` in column ``n div 4``; a snapshot is S =
ceil(N/4) columns and lane l carries a beat in column c only when 4c + l < N.
On each lane the beats of a snapshot come in column order, snapshots in time
order. tuser is 1 on the column-0 beats of the first snapshot of a frame (K/2
snapshots) and 0 on every other beat. Lanes l >= N hold tready low.

Each lane has an alignment FIFO of 8 beats. A column is released when every lane
it needs has its beat; column 0 of a snapshot is released no sooner than P
clocks after column 0 of the previous snapshot. While ingress is locked, lane l
holds tready low whenever its FIFO holds W S_l beats or more, where S_l is the
number of columns c with 4c + l < N. Each lane therefore holds at most W
snapshots of its own, and a source that runs ahead of P or of its sibling lanes
is throttled and nothing is dropped. W depends on N only:

.. list-table::
   :header-rows: 1

   * - S
     - W
     - Lane limit W S_l (beats)
   * - 1
     - 3
     - 3
   * - 2
     - 3
     - 3 or 6
   * - 3 or 4
     - 1
     - 2 to 4

While locked, lane l also holds tready low whenever its FIFO holds A_l beats
or more past its own last beat of the frame being released. While ingress
waits for column 0 of a frame, every beat in the FIFO counts. A_l is 3 on lane
0 and 2 on lanes 1 to 3, the smallest W S_l of any mode on that lane. A mode
change can be requested after a lane has taken beats of the frame that it
applies to, so this limit makes every lane enter every frame within the W of
any mode that the frame can carry.

W is the skew that a source may build between its lanes, counted in the
snapshots that ingress has begun to take from each lane. A source whose lanes drift
further apart is throttled on the lanes ahead.

After rst_n, a soft reset, or ENABLE going from 0 to 1, ingress searches for
frame sync. The search runs in steps of one snapshot. In each step every active
lane takes the S_l beats it carries in a snapshot, and a lane that has taken
them holds tready low until every other active lane has taken its own. The step
then ends.

- A lane discards every beat at its head with tuser = 0.
- A lane whose head beat has tuser = 1 holds that beat and keeps taking its
  beats of each step into its FIFO behind it.
- When every active lane holds such a beat, ingress locks, and that column is
  column 0 of the first snapshot of frame 0. This can happen in any clock of
  a step.
- At the end of a step, while some active lane holds no sync beat, a lane that
  holds one and has more than T_l - S_l beats in its FIFO empties the FIFO and
  searches on. T_l = (D_l + 1) S_l with D_l = min(4, floor(8 / S_l)) - 1.

A held sync beat therefore waits through D_l steps after the step in which it
was taken (3 with S_l = 1 or 2, and 1 with S_l = 3 or 4). W is the smallest
D_l of the mode's lanes, so D_l >= W on every lane, and W + D_l is less than
the 8 snapshots of the shortest frame. ``STATUS.LOCKED`` shows the state.
SYNC_ERR is not counted during the search.

A clear empties the FIFOs, and the steps of the search move every lane on by
one snapshot each, so a source that is not reset leaves every clear, and every
search, with its lanes at most W snapshots of the mode in use apart. A sync
beat taken first waits until every lane has taken the sync beat of the same
frame, and no lane holds a sync beat of the frame before while another takes
its own. Ingress therefore locks on the first frame whose sync beat no lane
had taken before the clear, never shifts elements between slots and never
pairs two frames. This holds after rst_n, a soft reset and ENABLE alike, and
also for a source that stalls all its lanes while one is not ready, where
N < 4 or 4 divides N, and at every clock after a mode change. Because W and
D_l depend on N only, it also holds when a mode with the same N is committed
between the clear and the lock, and after rst_n for a source that ran any
mode with that N before it.

A COMMIT between a clear and the lock that changes N is the exception. The
search takes the new mode's S_l beats a step from the first beat after the
clear, also from beats that the source still sends in the old order, so its
lanes can drift further apart than W. For such a change the source must start
every lane at the sync beat of one frame of the new mode.

A mode or weight commit request that control raises three or more clocks
before a frame's column 0 is released rides that frame. A request that control
withdraws can still ride a frame released up to two clocks after the last
clock in which it was high, and control counts that frame as one carrying the
request. A mode request pending
at lock applies to frame 0 after the lock, and the search uses that mode's
lanes. Column 0 of a new mode's first frame follows the last snapshot of the
old mode by at least the old mode's P. When N drops below 4, lanes l >= N
discard any beats left in their FIFO.

Once locked, ingress keeps its own frame grid of K/2 snapshots. A released beat
whose tuser differs from the grid (a sync off the grid, a missing sync, or lanes
that disagree) is processed normally on the grid; each column holding such a
beat increments ``SYNC_ERR_CNT`` once and sets ``IRQ_STATUS.SYNC_ERR``.

Mode change
-----------

The host writes ``MODE0`` and ``MODE1`` (a shadow that nothing reads until a
command), then writes ``MODE_CMD``.

- ``PREPARE`` checks the shadow. A legal mode enters the prepared state: every
  ready flag and queued solver write is dropped (see below for commits already
  riding a frame). If valid beams sit in both banks, the words of the next
  whole frame are copied into bank 0 as the engine
  reads them and every beam moves there at the following frame edge; otherwise
  every beam moves at once to the bank of the valid beams. Then
  ``STATUS.LAYOUT_READY`` rises. The copy needs frames to flow, so with ingress
  stopped LAYOUT_READY stays low. Outside the prepared state LAYOUT_READY reads
  1. From then until
  the change takes effect, host weight writes use the new mode's N, K and M and
  go to the other bank.
- ``COMMIT`` checks the shadow (again) and, if legal, requests the change. It
  applies to the first frame whose column 0 is released four or more clocks
  after the first clock of the write's access phase, and never to a frame
  released earlier. Note that ingress can still hold the first beats of a
  frame when the source stops, so a COMMIT written then can apply to that
  frame. Without a prior PREPARE it behaves as PREPARE followed by COMMIT, so
  no beam keeps weights into the new mode.
- ``TABLE_SWAP``, written together with COMMIT, makes the new mode read the
  shadow banks of both prototypes and the calibration table.

A rejected command changes nothing, sets ``MODE_STATUS.REASON`` and
``IRQ_STATUS.CFG_REJECT``, and completes without PSLVERR; both registers are
updated before the next APB access completes. While a change is prepared a
further PREPARE is refused with code 11, and a soft reset clears the prepared
state. PREPARE and COMMIT written together act as COMMIT, and a write with
neither does nothing. Bits of MODE0 and MODE1 outside their fields are
ignored. Within its field every value is kept as written and reads back as
written, and the checker judges it from the whole field, so an N of 17 to 31
or an M of 9 to 15 is refused with code 1 or 3 and never wraps to a legal
value. The reduced build (``IB_REDUCED``, for layout only) keeps the same
fields and refuses N above 8, K_LOG2 above 5 and M above 4 with codes 1, 2
and 3.
``STATUS.MODE_BUSY`` is high while a change is in flight (rule 11). When the first frame of the new mode enters,
``IRQ_STATUS.MODE_DONE`` is set. Both filter banks start the new mode with zero
history, and the state store is swept into the new mode's layout (section State
table). Beams that do not commit at the first frame of the new mode become not
valid and output zero until their first commit.

A commit that already rides a frame when PREPARE is accepted is not undone.
The weight store takes the PREPARE only once every frame carrying such a commit
has reached the engine, so the host sees the following in between:

- At each of those frames every ready beam that is not frozen flips exactly as
  without the PREPARE, and ``IRQ_STATUS.COMMIT_DONE`` is set.
- ``WSTATUS.READY`` keeps the bits of beams the host committed until they flip
  or the store takes the PREPARE, which clears the rest. Bits set by a refresh
  clear at the abort, a few clocks after the PREPARE, so those beams do not
  flip.
- A commit written before the PREPARE can still ride a frame whose column 0
  is released up to three clocks after the first clock of the PREPARE's
  access phase, and such a frame counts as one carrying a commit. A commit
  that no frame released by then carries is dropped. Its beams flip only if a
  frame of an earlier commit reaches the engine while they are still ready.
- ``STATUS.LAYOUT_READY`` stays low, and a ``WCOMMIT`` returns PSLVERR.

The wait is at most the few frames between a commit request and its frame
reaching the engine. A ``WCOMMIT`` is refused with PSLVERR whenever
LAYOUT_READY is low, that is from an accepted PREPARE (or a COMMIT without
PREPARE) until the layout is ready, and it commits nothing.

The prepared state of the weight store ends only when the first frame of the
new mode reaches the engine, or at a soft reset. Frames of the mode in use
never end it, and that includes the first frame after rst_n, which is a frame
of the reset mode unless a COMMIT taken before it changed the mode. A PREPARE
accepted before any frame has reached the engine therefore stays in force
exactly as a later one does.

While ``STATUS.PREPARED`` is high, a write to ``MODE0`` or ``MODE1`` returns
PSLVERR and is dropped. The shadow therefore still holds the mode whose layout
was prepared when COMMIT reads it. A host that wants another mode clears the
prepared state with a soft reset first.

Weights
-------

Each beam has a generation bit (the bank it reads), a valid flag and a ready
flag. The host writes a beam's weights into the bank it does not read, through
the table port, and then writes ``WCOMMIT`` with a beam mask.

- A beam in the mask becomes ready and its pending bank is locked. The commit
  rides the first frame whose column 0 is released four or more clocks after the
  setup phase of the write, and every ready beam that is not frozen flips at that frame, so each
  beam switches between two whole frames. A flipped beam becomes valid and its
  ready flag clears. ``IRQ_STATUS.COMMIT_DONE`` is set when a frame carrying a
  commit reaches the engine.
- While a mode change is prepared and LAYOUT_READY is high, a commit waits and
  rides the first frame of the new mode. While LAYOUT_READY is low a
  ``WCOMMIT`` returns PSLVERR and is dropped (see Mode change).
- A write to a weight of a beam that is not overridden in the effective mask,
  or whose pending bank is locked, or outside the layout of the mode in use
  (element >= N, bin >= K, beam >= M), returns PSLVERR and is dropped. So does a
  weight write between PREPARE and LAYOUT_READY.
- A frozen beam never flips. Freeze and override are written to shadow registers
  and become effective when no refresh runs and no commit is in flight; the
  effective masks are held from the start of a refresh until all its flips have
  passed the engine.

Refreshes
~~~~~~~~~

Beams that are neither frozen nor overridden belong to the adaptive core, and a
refresh solves and commits their weights. Refreshes start at update
boundaries. In a mode with TRAIN set the training decimator counts analysis
frames from the start of the mode or from the last boundary. Frame f is an
update boundary when the count is at least U, the ``UPDATE_PERIOD`` value in
the clock before the frame's first calibrated beat, and the count then
restarts. U = 0 gives no
boundary.

At a boundary control decides once:

- While a mode command is pending (from an accepted PREPARE or COMMIT until the
  change ends) or a soft reset drains, nothing starts and nothing is counted,
  because the weight store refuses solver writes then.
- If a refresh is running, the commit of the previous one has not taken
  effect, or its weight dump has not ended, the boundary is skipped. ``REFRESH_SKIP_CNT`` counts it and
  ``IRQ_STATUS.REFRESH_SKIP`` is set. Boundaries are never queued.
- Otherwise the solve set is sampled: the beams b < M that are neither frozen
  nor overridden in the effective masks. An empty set starts nothing and counts
  in neither ``REFRESH_CNT`` nor ``REFRESH_SKIP_CNT``, but the boundary still
  counts for scheduled scans. Any other set starts a refresh.

A refresh then runs as follows.

- From the boundary the effective masks, ``EPS``, ``S_FLOOR`` and ``FC_FS`` are
  held. ``JOB_STATUS.REFRESH_BUSY`` is high until the last weight is written,
  or after an abort until the solver has stopped.
- The refresh starts two clocks after its boundary clock, or, when a delay
  table access is in flight in the clock after the boundary clock, in the
  clock after that access completes. An access is in flight from the clock
  after its setup phase until the clock before its access phase completes. In
  the clock before it starts, the refresh takes a copy of the beam-set rows of
  the delay table (section Delay table) and solves every beam from that copy.
- The solver writes every weight of the solve set into each beam's free bank.
  A host write to one of these beams returns PSLVERR, as for any beam that is
  not overridden. At the last weight write ``REFRESH_CNT`` counts,
  ``IRQ_STATUS.REFRESH_DONE`` is set and ``REFRESH_CYCLES`` holds the clocks
  since the boundary.
- Once the store has landed every write, the beams of the set become ready and
  locked, and control requests a commit exactly as a ``WCOMMIT`` does. It rides
  the first frame whose column 0 is released four or more clocks later,
  together with any host commit waiting then. Every beam of the set flips at
  that frame, because the masks are still held.
- The commit has taken effect when that frame has reached the store and the
  flips have passed the engine's read stage (``WST_RD_LAT`` clocks). From then
  on the masks follow the shadow registers again and the next boundary can
  start a refresh.

An accepted PREPARE, a COMMIT without PREPARE and a soft reset (also one
started by clearing ENABLE) abort the refresh, whatever its state. The solver
stops and its writes are dropped until the change ends, which is when the first
frame of the new mode reaches the store or when the soft reset clears. Writes
still queued in the store at the abort may land or not, which is harmless
because the beam is not ready. Ready flags set by the solver that have not
flipped are cleared. Beams committed by the host keep theirs until the prepare
or the clear drops them, as before. A done reported after the abort is not
counted, and ``REFRESH_CYCLES`` keeps the count it had at the abort.
This also holds when the weight store takes the PREPARE only after frames
carrying a commit have reached the engine (section Mode change). Adaptation
restarts in the new mode from the swept state, and its first refresh is
committed as usual.

Training
--------

In a mode with TRAIN set, analysis frame f (numbered from the first frame of
the mode) is selected when f mod R = 0 and ``CTRL.TRAIN_EN`` is 1 at the
frame's first calibrated beat. A selected frame is copied whole into one of two
training buffers. The array trains complete buffers in the order they were
filled, and a buffer is free again once the array has read all its rows.

A selected frame that finds both buffers holding rows, in the clock after its
first calibrated beat, is skipped. ``TRAIN_SKIP_CNT`` counts it and
``IRQ_STATUS.TRAIN_SKIP`` is set. With rule 10 and nothing holding the array,
no frame is skipped outside the drain after a mode change or a soft reset.

Training holds
~~~~~~~~~~~~~~

A refresh, a scan group and a state dump hold training from a start point
until the job gives the array back. While training is held, a buffer whose
frame has its first calibrated beat at or after the start point waits. The
other buffers are trained before the job takes the array, and nothing is
trained while the job has it. The start points are:

- for a refresh, the first calibrated beat of its boundary frame, so the
  boundary frame waits. Only a boundary that starts or latches a refresh is a
  start point, and a skipped boundary or one with an empty solve set changes
  nothing.
- for a state dump, the access phase of the ``DUMP_CTRL`` write when no
  refresh, scan group or earlier dump has the array or is finishing with it.
  Otherwise it is the clock in which that job gives the array back.
- for the first group of a scan, the third clock after the scan starts (the
  setup clock of the START write or the boundary clock is clock 0), or later
  when the start waits for a delay table access or a stopped scan. For every
  later group it is the clock in which the group before it ends.

A refresh gives the array back at its last weight write, a scan group at its
end and a state dump when it ends. Boundaries that come while another job
holds training are handled as follows:

- A boundary that starts or latches a refresh while a scan group or a dump
  waits for the array lets the refresh go first. The buffers filled before the
  boundary are trained, the refresh takes the array, and the group or dump
  asks again, with a new start point, when the refresh gives the array back.
  A group or dump whose wait ends in the boundary clock or the clock after it
  takes the array first, and the next case applies.
- A boundary that starts or latches a refresh while a scan group or a dump has
  the array keeps training held from the end of that job until the refresh
  takes the array. Buffers filled before the boundary stop waiting but are
  trained only once that job has given the array back, and before the refresh
  takes it, so the refresh solves on exactly the frames selected before its
  boundary.

By rule 10 the buffers filled before a start point have been read when the
second frame after it is selected. So while a job has the array, the first two
frames selected from its start point fill the buffers and the third is the
first that is skipped. A boundary that comes while a dump has the array does
not move this start point, because the frames selected before the boundary
cannot train until the dump ends. When the dump ends they are trained, frames
selected after their buffers are free fill them again and wait for the
refresh, and a second run of skips can follow while the refresh keeps the
array.

Soft reset and enable
---------------------

Clearing ``CTRL.ENABLE`` or writing ``CTRL.SOFT_RESET`` stops ingress (tready
low) at once. Each egress lane keeps the beat it is offering until the sink
takes it, then the datapath, its FIFOs and the pending mode and weight requests
are cleared. A COMMIT that ingress has not taken is a pending request, so the
clear drops it and ``ACTIVE0``/``ACTIVE1`` show the mode in use again.
Registers, tables, the active mode and generation, and the beams' generation
and valid flags are kept. The training state is swept (section State table). ``STATUS.SRST_BUSY`` is high until the
clear is done, then ``IRQ_STATUS.SRST_DONE`` is set; with ENABLE set ingress
then searches for frame sync.

The clear never carries a valid beam into a mode it was not committed in. When
the first frame of a new mode reaches the engine in the clock of the clear,
the weight store still ends the old layout at that frame, so every beam becomes
not valid (the clear has dropped every ready flag, so nothing flips). When the
clear discards the new mode's frames before one reaches the engine, the first
frame after the clear is that mode's first frame and has the same effect. A
commit riding a frame that reaches the engine in the clock of the clear is
dropped with the other pending requests. It flips nothing and does not set
``IRQ_STATUS.COMMIT_DONE``, and no later frame carries it.

A refresh, scan or state dump started after a soft reset, or after rst_n,
starts without new input. The exception is a soft reset that comes after
ingress has taken a mode change and before the training state store has
turned to the new mode. The store turns once the new mode's first frame has
reached the training decimator and the old mode's rows in the array have
retired, which can be shortly after ``STATUS.MODE_BUSY`` falls. After such a
soft reset the store stays in the old mode until the first frame after the
clear reaches the decimator, and a job waits for that frame. Meanwhile its
bit of ``JOB_STATUS`` stays high and it writes nothing, and a mode command or
another soft reset aborts it as usual. The host cannot see when the store
turns, so after a soft reset close to a mode change it must send at least one
frame before it waits for a job to end.

Ingress takes no beat from the second clock after the access phase of the
write. The beat an output lane offers in the clock after the access phase is
the last of the old stream, and the clear waits until every such beat is
taken.

During rst_n and the two synchronizer clocks after it, apb_pready is low, every
rx_tready is low and every tx_tvalid is low. The setup phase of an APB access may fall
in the first clock after that, and the access completes with the usual wait
states. Input beats are taken once ENABLE is set.

Register map
------------

All registers are 32 bits. An access to an unlisted address returns PSLVERR.
Bits outside the listed fields read 0 and ignore writes. Writes to read-only
registers are ignored. RW registers honour pstrb per byte;
``MODE_CMD``, ``WCOMMIT`` and ``TBL_DATA`` need pstrb = 1111, otherwise PSLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4942_4D56
     - ASCII "IBMV".
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     -
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ENABLE, [1] SOFT_RESET (write 1 starts, reads 1 until done), [2]
       TRAIN_EN.
   * - 0x00C
     - STATUS
     - RO
     - 0x0000_0010
     - [0] MODE_BUSY, [1] PREPARED, [2] SRST_BUSY, [3] LOCKED, [4]
       LAYOUT_READY, [5] TRAIN_BUSY (a training frame is being copied, a
       buffer holds rows not yet read, or the array holds a row), [8] GEN
       (generation of frames now entering).
   * - 0x010
     - MODE0
     - RW
     - 0x0001_0404
     - [4:0] N, [10:8] K_LOG2, [19:16] M, [24] TRAIN. Shadow.
   * - 0x014
     - MODE1
     - RW
     - 0x0001_0001
     - [12:0] P, [28:16] R. Shadow.
   * - 0x018
     - MODE_CMD
     - WO
     - 0
     - [0] PREPARE, [1] COMMIT, [2] TABLE_SWAP.
   * - 0x01C
     - MODE_STATUS
     - RO
     - 0
     - [3:0] REASON of the last rejected command or refused job register write
       (0 when the last mode command was taken).
   * - 0x020
     - ACTIVE0
     - RO
     - 0x0001_0404
     - Active mode of the newest generation, MODE0 layout, [31] TBL_SEL.
   * - 0x024
     - ACTIVE1
     - RO
     - 0x0001_0001
     - Active mode, MODE1 layout.
   * - 0x028
     - WCOMMIT
     - WO
     - 0
     - [7:0] beams to commit.
   * - 0x02C
     - WSTATUS
     - RO
     - 0
     - [7:0] READY, [15:8] VALID, [23:16] GEN per beam.
   * - 0x030
     - FREEZE
     - RW
     - 0
     - [7:0] shadow freeze mask.
   * - 0x034
     - OVERRIDE
     - RW
     - 0xFF
     - [7:0] shadow override mask. The reduced build keeps bits 3:0 of FREEZE
       and OVERRIDE; OVERRIDE resets to 0x0F and EFFECTIVE to 0x0F00.
   * - 0x038
     - EFFECTIVE
     - RO
     - 0xFF00
     - [7:0] effective freeze, [15:8] effective override.
   * - 0x040
     - TBL_SEL
     - RW
     - 0
     - [2:0] table: 0 analysis prototype, 1 synthesis prototype, 2 calibration,
       3 weights, 4 delay, 5 training state. 6 and 7 select no table, and a
       TBL_DATA access then returns PSLVERR.
   * - 0x044
     - TBL_ADDR
     - RW
     - 0
     - [3:0] ELEMENT, [10:4] BIN, [13:11] BEAM. Prototypes use [9:0] INDEX
       and the state table [16:0]. The reduced build's fields are given under
       Table port.
   * - 0x048
     - TBL_DATA
     - RW
     - 0
     - Prototypes [15:0], calibration I [15:0] and Q [31:16], weight words
       as listed under Weight word, state words as listed under State table.
   * - 0x050
     - IRQ_STATUS
     - W1C
     - 0
     - [0] CFG_REJECT, [1] SYNC_ERR, [2] EGRESS_DROP, [3] MODE_DONE, [4]
       COMMIT_DONE, [5] SRST_DONE, [8] REFRESH_DONE, [9] REFRESH_SKIP, [10]
       SCAN_DONE, [11] AXI_ERROR, [12] TRAIN_SKIP, [13] SCAN_ERROR, [14]
       DUMP_DONE.
   * - 0x054
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits.
   * - 0x060
     - SYNC_ERR_CNT
     - RO, WC
     - 0
     - Saturating. Reads do not change it; any write clears it.
   * - 0x064
     - IN_FRAME_CNT
     - RO, WC
     - 0
     - Frames entered.
   * - 0x068
     - OUT_FRAME_CNT
     - RO, WC
     - 0
     - Output frames started at egress.
   * - 0x070 + 4e
     - DROP_CNT[e]
     - RO, WC
     - 0
     - Output samples dropped on lane e.
   * - 0x080
     - UPDATE_PERIOD
     - RW
     - 0
     - [15:0] U, training-mode frames between update boundaries. 0 stops
       refreshes.
   * - 0x084
     - LAMBDA
     - RW
     - 0xFF00
     - [15:0] forgetting factor L as an unsigned fraction, lambda = L / 2^16.
       Each row takes the value in force when it is admitted.
   * - 0x088
     - EPS
     - RW
     - 0x0010
     - [15:0] loading eps as an unsigned fraction, eps = EPS / 2^16. A
       write that would leave EPS below 0x0010 returns PSLVERR and is
       dropped.
   * - 0x08C
     - S_FLOOR
     - RW
     - 0x0001
     - [15:0] loading floor s_floor, LSB 2^-36 in the absolute units of d. In
       the scaled units of bin k it is s_floor 2^-e_k.
   * - 0x090
     - FC_FS
     - RW
     - 0
     - [31:0] f_c/Fs, signed, LSB 2^-24.
   * - 0x0A4
     - JOB_STATUS
     - RO
     - 0
     - [0] REFRESH_BUSY, [1] SCAN_BUSY, [2] AXI_ERROR (sticky, W1C), [3]
       WDUMP_BUSY, [4] SDUMP_BUSY. See Scan and dump registers.
   * - 0x0A8
     - REFRESH_SKIP_CNT
     - RO, WC
     - 0
     - Update boundaries skipped because a refresh was running or not yet
       committed, or its weight dump had not ended.
   * - 0x0AC
     - TRAIN_SKIP_CNT
     - RO, WC
     - 0
     - Selected training frames skipped because both buffers held rows.
   * - 0x0B0
     - TRAIN_ROW_CNT
     - RO, WC
     - 0
     - Training rows retired, both chains together.
   * - 0x0B4
     - REFRESH_CNT
     - RO, WC
     - 0
     - Refreshes whose last weight was written.
   * - 0x0B8
     - REFRESH_CYCLES
     - RO
     - 0
     - Clocks from the update boundary of the last started refresh to its last
       weight write, saturating.

Access timing
-------------

Plain registers answer with no wait states and a register write takes effect
at the edge that ends the setup phase. A ``MODE_CMD`` write takes exactly two
wait states, and ``MODE_STATUS``, ``STATUS`` and ``ACTIVE0``/``ACTIVE1`` are up to
date when it completes. A ``TBL_DATA`` access waits 1 to 8 clocks; one refused
by control answers at once. Any address with paddr[15:8] not zero returns
PSLVERR. irq follows a status change by one clock.

- A COMMIT written together with PREPARE prepares again, so waiting commits are
  dropped. TABLE_SWAP is read only together with COMMIT. Rule 11 also refuses
  commands while ``STATUS.SRST_BUSY`` is high.
- A change ends at the first output frame of the new generation at egress, or
  at the clear of a soft reset. ``STATUS.PREPARED`` is high from an accepted
  PREPARE or COMMIT until the first frame of the new mode enters. ``ACTIVE0``
  and ``ACTIVE1`` show the newest mode, including a committed one that ingress
  has not taken yet. ``CTRL.SOFT_RESET`` reads 1 during any drain, including
  one started by clearing ENABLE.
- ``STATUS.LAYOUT_READY`` falls at PREPARE (or a COMMIT without PREPARE) and
  rises when the weight store reports the layout ready with no commit in
  flight, when the new mode reaches egress, or at a soft reset.
- A ``WCOMMIT`` with mask 0 does nothing. The effective masks follow FREEZE and
  OVERRIDE only while no unfrozen ready beam, no commit riding a frame, no
  waiting commit and no refresh exist, so a frozen ready beam can still be
  unfrozen. A refresh counts from its boundary until its commit has taken
  effect or it is aborted.
- While no refresh runs, ``EPS``, ``S_FLOOR`` and ``FC_FS`` reach the solver
  and the steering generator one clock after the write. ``REFRESH_CYCLES``
  counts the boundary clock as 0 and the clock of the last weight write as the
  result, and a read during a refresh returns the count so far.
- A delay table access that is in flight at a boundary completes normally, and
  the refresh starts after it (see Refreshes).
- A ``MODE0`` or ``MODE1`` write refused because a change is prepared answers
  with no wait states. The ``MODE_CMD`` write that prepares has already raised
  ``STATUS.PREPARED`` when it completes, so the next access sees the refusal.
- Any write clears a counter whatever pstrb says, and the events in the clock
  of the clear are counted. Both chains can retire a row in one clock, and
  ``TRAIN_ROW_CNT`` then adds two. A new interrupt event wins over a W1C in the
  same clock, and the W1C honours pstrb per byte.
- ``TBL_ADDR`` advances after every ``TBL_DATA`` access, including one answered
  with PSLVERR, so a host stream keeps its address sequence. A read that errors
  returns 0. The pstrb rule for ``TBL_DATA`` applies to writes only.

Table port
----------

``TBL_SEL`` picks a table and ``TBL_ADDR`` an entry. Each access to
``TBL_DATA`` reads or writes that entry and then adds one to ``TBL_ADDR``, so
ELEMENT carries into BIN and BIN into BEAM. For the state table all 17 bits
count as one number. For every other ``TBL_SEL`` value only bits 13:0 count, so
BEAM wraps to 0 and bits 16:14 are kept. An access waits (pready low) for at
most 8 clocks.

In the reduced build every field is as wide as its limit: ELEMENT [2:0], BIN
[7:3] and BEAM [9:8], of which bits 9:0 count; INDEX [7:0]; delay row [11:3],
with rows 0 to 3 the beam sets, 4 to 259 the scan directions and 260 to 511 out
of range; and the state table has WORD [1:0], column [4:2], row [7:5] and bin
[12:8].

.. list-table::
   :header-rows: 1

   * - Table
     - Entries
     - Write goes to
     - Read
   * - Analysis prototype h (bits 31:16 read as zero)
     - INDEX 0 .. 8K-1
     - Shadow bank
     - Shadow bank
   * - Synthesis prototype g
     - INDEX 0 .. 8K-1
     - Shadow bank
     - Shadow bank
   * - Calibration c
     - (BIN, ELEMENT)
     - Shadow bank
     - Shadow bank
   * - Weights w
     - (BEAM, BIN, ELEMENT) through the mode in use
     - The beam's pending bank
     - Not readable, returns 0
   * - Delay tau
     - (row, ELEMENT), see below
     - Rows 0 to 7: the shadow. Rows 8 to 263: the table
     - As for a write
   * - Training state
     - (bin, row, column, word), see below
     - Not writable, returns PSLVERR
     - The state the array trains

The shadow bank is the one the newest mode does not read. A write or read of a
shadow bank while a mode change is in flight returns PSLVERR, because frames of
the old mode may still read it. Tables are RAM and are not reset; the host loads
every entry a mode uses before enabling it.

Weight word
~~~~~~~~~~~

A weight is written, stored, used and dumped as one 32-bit word with two
signed mantissa parts and an unsigned exponent. Its value is ``(re + j im)
2^(EXP - 17)``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 13:0
     - re, signed
   * - 27:14
     - im, signed
   * - 31:28
     - EXP

Every word is a legal weight, and the engine applies it exactly
(``doc/architecture.rst``, Beam weighting). Unity is 0x50001000. The solver
writes the smallest EXP that holds both rounded parts (``doc/architecture.rst``,
Backward solve and normalization), so its weights lie within +-64 and keep an
LSB of 2^-17 below 1/16.

Delay table
~~~~~~~~~~~

The delay table holds tau, the delay of one element in input sample periods,
for each of 8 beam sets and 256 scan directions. A refresh steers beam b with
beam-set row b, and a scan steers direction d with scan-direction row 8 + d,
so a scan reads only the scan-direction rows and a refresh only the beam-set
rows.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - TBL_ADDR[3:0]
     - ELEMENT
   * - TBL_ADDR[12:4]
     - Row: 0 to 7 beam sets, 8 to 263 scan directions
   * - TBL_DATA[23:0]
     - tau, signed, LSB 2^-16 sample period
   * - TBL_DATA[31:24]
     - Sign extension of tau on read, ignored on write

TBL_ADDR bits 16:13 are ignored. An access to a row from 264 to 511 returns
PSLVERR, and a read of it returns 0.

The beam-set rows (0 to 7) are a shadow that the host writes and reads at any
time. No access to them is refused, and a read returns the last value
written. Each refresh takes a copy of all eight rows in the clock before it
starts (section Refreshes) and steers from that copy until it ends, so a write
never changes the refresh that is running:

- a write whose access completes before the clock in which a refresh starts
  is seen by that refresh;
- a write whose access completes later is seen by the next refresh that
  starts;
- a scan never reads these rows.

The scan-direction rows (8 to 263) have no shadow. An access to one of them
while a refresh or a scan runs returns PSLVERR and is dropped. A refresh runs
from the clock after its boundary clock until ``JOB_STATUS.REFRESH_BUSY``
falls. A scan runs
from its START or boundary until ``JOB_STATUS.SCAN_BUSY`` falls, and after an
error or abort also until the solver has retired its rows (section Starting a
scan). A write to a scan-direction row is seen by every scan that starts after
its access completes, and a scheduled scan whose boundary finds such an access
in flight waits for it.

State table
~~~~~~~~~~~

The state table shows the stored D, U, block exponent e and trace T of every
bin, in the units of ``architecture.rst`` (section Training), in the layout of
the mode the store holds. Control forwards every state table access to the
state store, also while a mode change is in flight. The one exception is a
state dump. While ``JOB_STATUS.SDUMP_BUSY`` is high, control refuses every
state table access itself, and it answers PSLVERR at once.

After a mode change the store sweeps and takes the new mode's N and K once
every row of the old mode that was in a training buffer or in flight has
retired or been dropped. It does so whether or not the new mode trains a row,
and also when the new mode has TRAIN = 0. Rows of the old mode that the array
has not taken when the first frame of the new mode reaches the training
decimator are dropped. Rows it has taken still train and are then swept, so
``TRAIN_ROW_CNT`` may or may not count them. A refresh, a scan group or a state dump of the new mode takes the
array only after the sweep. It therefore always sees the new layout, and the
swept state in every bin that no row of the new mode has reached.

.. list-table::
   :header-rows: 1

   * - TBL_ADDR bits
     - Field
   * - 1:0
     - WORD
   * - 5:2
     - Column i
   * - 9:6
     - Row j
   * - 16:10
     - Bin k

.. list-table::
   :header-rows: 1

   * - Entry
     - Word 0
     - Word 1
     - Word 2
     - Word 3
   * - i > j
     - re(u_ji), sign-extended
     - im(u_ji), sign-extended
     - 0
     - 0
   * - i = j
     - d_j[31:0]
     - d_j[37:32]
     - q.m
     - q.x, sign-extended
   * - j = 1, i = 0
     - e, sign-extended
     - T[31:0]
     - T[37:32]
     - 0

Any other entry reads 0, and so does every entry with i or j >= N or k >= K. A
swept bin reads as swept (D = 0, q = 0, U = I, e = 0, T = 0).

A mode with TRAIN = 0 keeps no state. The store still sweeps and takes its N
and K, also when K N (N + 1) / 2 exceeds the 8,704 entries of rule 9. From
that sweep until the store sweeps into the next mode every entry reads 0, so
every bin k < K reads as swept. Such a read never addresses the state RAM,
so no address can return the state of another bin.

A read while the array holds a row, and every write, returns PSLVERR, in any
mode. To read a settled state the host clears ``CTRL.TRAIN_EN`` and waits for
``STATUS.TRAIN_BUSY`` to read 0.

Interrupts and counters
-----------------------

irq is high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero. Status bits are set by
events whatever the enable mask and are cleared by writing 1. Counters saturate
at 2^32 - 1. REFRESH_DONE is set in the clock after the last weight write of a
refresh and REFRESH_SKIP in the clock after a skipped boundary, together with
the counters ``REFRESH_CNT`` and ``REFRESH_SKIP_CNT``. Bits 6, 7 and
15 to 31 read 0 and cannot be enabled.

Egress
------

Output lane e is active when e < M. Bytes of tx_tdata outside tkeep are zero.
``OUT_FRAME_CNT`` counts each output frame once, not once per lane. Each lane has a FIFO of 64 beats. A sample
that arrives while its lane's FIFO is full is dropped, counted in
``DROP_CNT[e]`` and sets ``IRQ_STATUS.EGRESS_DROP``; nothing upstream stalls.
The synthesis bank emits each output frame of K/2 samples as soon as it is
complete, at most one beat a clock, and a sample reaches tvalid 4 clocks after
it arrives at egress. A lane holds 64 beats in its FIFO plus the beat on offer.

.. list-table:: Stall allowance per lane
   :header-rows: 1

   * - Duty
     - Stall absorbed without loss
   * - P = 1
     - 60 clocks of tready low in total, because a sample arrives every clock
       and the lane never catches up.
   * - P = 2
     - One stall of up to 120 clocks at any K. The lane then drains at half a
       beat a clock before it can absorb another stall that long.
   * - After a mode change
     - The P = 1 allowance holds while the synthesis bank drains its flush and
       queue, about 1,700 clocks for K = 128 to 16 at P = 2.

A soft reset empties the FIFOs but keeps a beat already on offer until it is
taken. Samples that arrive while the datapath is held count as drops once more
than 64 arrive.

AXI4 writer
-----------

The AXI4 master writes the results of scans and dumps, one job at a time. A
job is a 16-byte-aligned start address and a number of 16-byte beats, written
in address order with every byte enabled.

- A burst covers the beats of the job inside one aligned 256-byte chunk, so
  only the first and last bursts of a job can be shorter than 16 beats and no
  burst crosses a 4 KB boundary.
- A burst's address is offered only when the writer holds all its data, so
  wvalid never falls inside a burst for lack of data. Write data of a burst
  can be offered before its address is accepted, but not before its awvalid
  has risen.
- At most 4 bursts are outstanding, counted from the clock awvalid rises to
  the clock the response is taken. With responses within 40 clocks of a
  burst's last beat, and awready and wready high, the writer sustains one beat
  a clock.
- Responses are taken in order. A response with no burst outstanding is
  ignored.

The jobs are the groups of a scan, the final sums of a summed scan, the
weight dump and the state dump. Between jobs the order is free, and a job
that waits for the writer stalls only its own source.

An error response (SLVERR or DECERR) fails the job. Every error response sets
``JOB_STATUS.AXI_ERROR``, which stays set until the host writes 1 to it, and
``IRQ_STATUS.AXI_ERROR``. The bursts already offered are completed and their
responses collected, and no later burst of the job is offered. The source
still runs to the job's last beat, which the writer takes without writing.
A failed scan job ends the scan after its group (see Spectrum scan), and a
failed dump ends without ``DUMP_DONE``.

A soft reset lets every burst that has been offered send all its beats and
collects its responses before ``STATUS.SRST_BUSY`` falls, so the interconnect
never sees a short burst. The rest of the job is dropped without writing. A
mode command that aborts a scan or a dump drops its job the same way.
During rst_n and the two synchronizer clocks after it awvalid, wvalid and
bready are low, and bready rises in the clock after. A reset of the block
alone cuts a burst in flight, so the interconnect must be reset with it.

Spectrum scan
-------------

A scan computes the Capon spectrum P = 1/(a^H R^-1 a) of the mode in use for
D = ``SCAN_CTRL.LAST_DIR`` + 1 directions, the delay table rows 8 to 7 + D,
and every bin k < K. R is the bin's stored state with the same diagonal
loading as a refresh, so P = 2^e_k / s with s from the forward solve of the
direction's steering vector (``architecture.rst``, section Spectrum scan).

Results are IEEE-754 binary32. Each P is exact: P = r 2^e_k, where r is the
array's reciprocal of s (an 18-bit mantissa, ``architecture.rst``, section PE
float), is written with the 18 bits of r at the top of its significand and
zeros in the six bits below. A value of 2^128 or more is +Inf, a value below
2^-126 is +0, and s = 0 gives +Inf. No value is negative, subnormal or NaN.

Starting a scan
~~~~~~~~~~~~~~~

A scan starts when the host writes ``SCAN_CTRL`` with START set, or at an
update boundary when ``SCAN_CTRL.PERIOD`` is not zero. A start that finds a
scan running is dropped. A host START is refused with PSLVERR, code 13 in
``MODE_STATUS.REASON`` and ``IRQ_STATUS.CFG_REJECT`` while a scan runs, while
a mode command is pending (from an accepted PREPARE or COMMIT until the change
ends) or a soft reset drains, or when the mode in use has TRAIN = 0. The other
fields of that write are still taken, and an accepted START leaves
``MODE_STATUS`` as it was.

Scheduled scans follow a count of the update boundaries that control decides
on (see Refreshes, so not those during a mode command or a soft reset drain).

- The count is zero after rst_n. It is cleared by a soft reset (also one
  started by clearing ENABLE) and by every ``SCAN_CTRL`` write that changes
  PERIOD, including one whose START is refused. A write that leaves PERIOD as
  it was, such as a START with the same PERIOD or a write with pstrb[2] low,
  keeps the count.
- While PERIOD is not zero, every decided boundary adds one. The boundary that
  brings the count to PERIOD starts a scan, or is dropped if a scan is
  running, and clears the count. While PERIOD is zero the count stays at zero.
- The clear of a write takes effect at the edge that ends its setup phase,
  together with the new PERIOD. A boundary decided in that setup clock is not
  counted and starts no scheduled scan.

The first scheduled scan after a write that changes PERIOD is therefore
started by the PERIOD-th decided boundary after that write, and a mode change
neither clears nor advances the count.

At its start the scan samples SUM_BINS, LAST_DIR and ``SCAN_BASE``. From the
start until the scan ends, ``EPS``, ``S_FLOOR`` and ``FC_FS`` are held for it
as they are for a refresh, and an access to a scan-direction row of the
delay table returns PSLVERR.
``JOB_STATUS.SCAN_BUSY`` is high from the start until the scan ends.

A scan that ends with an error or an abort leaves the solver retiring the
rows in flight. Until they have retired the scan-direction rows still return
PSLVERR, and a START taken in that time (SCAN_BUSY reads 1 again) waits for
them before the first group asks for the array.

Order and arbitration
~~~~~~~~~~~~~~~~~~~~~

The scan works through groups of 16 bins (bins 16g to 16g + 15) in
increasing g. For each group it takes the array, loads the 16 working
copies and runs the directions in increasing order, 16 bins each.

- A group takes the array once the training frames waiting when it asks have
  been issued, and in a new mode only after the sweep of section State table.
  It therefore waits for at most two training frames. Frames selected while
  the scan holds training wait and may be skipped (section Training holds).
  Between two groups the array is released, so training gets up to two frames
  between groups.
- A refresh always goes first. A refresh that starts while a group runs gets
  the array at the next (direction, bin) item, after the rows in flight have
  retired. When the refresh has written its last weight, the scan reloads its
  group and goes on from the item where it stopped. A refresh that starts
  while a scan waits between groups goes ahead of the next group.
- A state dump that is requested while a scan runs takes the array between
  two groups.

With U >= 1 and training at its legal maximum rate, every group therefore
starts within two training frames, one refresh and one state dump of asking.

Layout
~~~~~~

With SUM_BINS = 0 the scan writes P(d, k) at byte address
``SCAN_BASE + 64 (D (k div 16) + d) + 4 (k mod 16)``. Each group is one
writer job of 4D beats at ``SCAN_BASE + 64 D g``, in direction order, with
bins 16g to 16g + 3 in the first beat of a direction (bin 16g in bits
31:0). At K = 16 this is a plain array of D rows of 16 bins.

With SUM_BINS = 1 the scan writes S(d), the sum of P(d, k) over every bin,
at ``SCAN_BASE + 4 d`` as one job of ceil(D/4) beats after the last group.
Words of the last beat above direction D - 1 are 0. The sum is formed in
increasing k, starting with S = P(d, 0), and every addition is a binary32
addition rounded to nearest even (numpy.float32 gives the same results).

Ending a scan
~~~~~~~~~~~~~

A scan ends when its last job is complete. ``SCAN_CNT`` counts it,
``SCAN_CYCLES`` holds the clocks from the start to the end, and
``IRQ_STATUS.SCAN_DONE`` is set. A scan also ends, with
``IRQ_STATUS.SCAN_ERROR`` and neither the count nor SCAN_DONE, when:

- a response of one of its jobs is an error. The group still runs to its
  end, the writer takes its remaining beats without writing them, and no
  later group is written.
- an accepted PREPARE, a COMMIT without PREPARE or a soft reset aborts it.
  The array is given back when the rows in flight have retired, and the
  job is dropped as the AXI4 writer section states.

Memory that a scan has not reached keeps its old contents. The host reads
the results once SCAN_DONE is set.

Dumps
-----

Weight dump
~~~~~~~~~~~

With ``DUMP_CTRL.WEIGHTS`` set, every refresh is followed by a weight dump
once its commit has taken effect. The dump captures the weights the beam
weighting engine reads in the frames that follow, in the engine's own order,
so it shows exactly the weights in use. The engine walks the bins in the
order q = 2 (k mod K/2) + k div (K/2), so bins k and k + K/2 are neighbours.
Weight (beam b, bin k, element n) goes to byte
``WDUMP_BASE + 4 ((q M + b) N + n)`` as the weight word of section Weight
word, in one job of K N M / 4 beats. A beam that is not valid in the mode in use
dumps as zero.

The dump takes one frame for every 32 weights at most, so it needs frames to
flow. While it runs, update boundaries are skipped and counted as if the
refresh had not committed, so no refresh changes the weights under it. A
host commit during a dump flips its beams between two captured words, so
the dump shows the new weights of those beams from some word on. A mode
command or a soft reset aborts the dump, and a dump is not started for a
refresh whose commit did not take effect. While WEIGHTS is set,
``JOB_STATUS.WDUMP_BUSY`` is high from the moment control requests the
refresh's commit until the dump ends, and ``IRQ_STATUS.DUMP_DONE`` is set when
it ends without an error.

State dump
~~~~~~~~~~

Writing ``DUMP_CTRL`` with STATE set requests a dump of the training state.
It is refused with PSLVERR and code 13 while a state dump is requested or
runs, while a mode command is pending or a soft reset drains, or when the
mode in use has TRAIN = 0. The other fields of that write are still taken.

The dump takes the array as a scan group does (after the waiting training
frames, never ahead of a refresh, between two scan groups) and holds it until
its last entry has been read, so it shows one settled state. The dump writes one
beat per entry of the state table (section State table), the four words of
the entry in bits 31:0, 63:32, 95:64 and 127:96. For each bin k from 0 to K
- 1 it writes first the entry (row 1, column 0) with e and T, then for each
row j from 0 to N - 1 the entries of columns j to N - 1. That is
K (1 + N (N + 1) / 2) beats, one job at ``SDUMP_BASE``, and the entry
(k, j, i) with i >= j sits at beat ``k (1 + N (N + 1) / 2) + 1 + j N - j (j
- 1) / 2 + (i - j)``.

A refresh whose boundary comes while the dump holds the array takes the array
when the dump ends, after the frames selected before its boundary (section
Training holds).

While the dump runs, a host access to the state table returns PSLVERR.
``JOB_STATUS.SDUMP_BUSY`` is high from the request until the dump ends, and
``IRQ_STATUS.DUMP_DONE`` is set when it ends without an error. A mode command
or a soft reset aborts it.

Scan and dump registers
-----------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x094
     - SCAN_CTRL
     - RW
     - 0
     - [0] START (reads 0), [1] SUM_BINS, [15:8] LAST_DIR (D - 1), [23:16]
       PERIOD, update boundaries between scheduled scans (0 for host starts
       only).
   * - 0x098
     - SCAN_BASE
     - RW
     - 0
     - [31:4] byte address of the results, [3:0] read 0.
   * - 0x09C
     - DUMP_CTRL
     - RW
     - 0
     - [0] WEIGHTS, dump the weights after every refresh, [1] STATE (reads 0).
   * - 0x0A0
     - WDUMP_BASE
     - RW
     - 0
     - [31:4] byte address of the weight dump, [3:0] read 0.
   * - 0x0BC
     - SDUMP_BASE
     - RW
     - 0
     - [31:4] byte address of the state dump, [3:0] read 0.
   * - 0x0C0
     - SCAN_CNT
     - RO, WC
     - 0
     - Scans that ended without an error.
   * - 0x0C4
     - SCAN_CYCLES
     - RO
     - 0
     - Clocks from the start of the last scan that ended without an error to
       its end, saturating. The setup clock of the START write, or the
       boundary clock, counts as 0.

A write to ``SCAN_BASE``, ``WDUMP_BASE`` or ``SDUMP_BASE`` with pstrb[0] set
and bits 3:0 not zero is refused by the configuration checker: it returns
PSLVERR, changes nothing, sets code 12 in ``MODE_STATUS.REASON`` and
``IRQ_STATUS.CFG_REJECT``.
A base is sampled when its job is formed, so a write while a scan or dump
runs applies to the next one.

``JOB_STATUS`` bits: [0] REFRESH_BUSY, [1] SCAN_BUSY, [2] AXI_ERROR (sticky,
write 1 to clear; an error response in the clock of the clear wins), [3]
WDUMP_BUSY, [4] SDUMP_BUSY. The interrupts SCAN_DONE, AXI_ERROR, SCAN_ERROR and
DUMP_DONE are ``IRQ_STATUS`` bits 10, 11, 13 and 14, set in the clock after
their event.
