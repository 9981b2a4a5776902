# Reference model

The model is bit-exact with the main path of `doc/architecture.rst` at transaction level. It takes APB accesses and whole input frames, and gives the read data, the PSLVERR answers and every output sample. It does not count clocks, so anything that depends on timing is pinned by the host program: a command written while the source is paused before frame f applies to frame f, and the host polls status before an access whose outcome depends on how far the pipeline has drained.

| File | Contents |
| --- | --- |
| `fixed.py` | Integer arithmetic, FFT, analysis, calibration, beam weighting, synthesis, with block widths as parameters |
| `ib_model.py` | Registers, tables, mode and weight control, sync error counting, frames per mode, frame selection and the stored training state |
| `reference.py` | The same chain in float64, MVDR weights, and the lambda-weighted factor of the training rows |
| `proto.py` | Prototype design, writes `dv/tests/cases/proto_k<K>.txt` |
| `vectors.py` | Scenario to `host.txt`, `rx<l>.txt`, `tx<e>.txt`, `meta.txt` and, for a float64 check, `float.txt` |
| `random_scenario.py` | A scenario drawn from one seed and checked on the model, then written by `vectors.py` (see `dv/top/README.md`) |
| `study.py` | Wordlength study of `doc/wordlength.rst` |
| `sgr.py` | Training array and state store: PE float, SGR update, renormalization, state-table words, with the array widths as parameters |
| `study_sgr.py` | Wordlength study of the training array (`make study-sgr`) |
| `study_loop.py` | Wordlength study of the whole adaptive loop against the four targets and the solver accuracy tests (`make study-loop`) |
| `test_model.py` | Self-tests (`python -m pytest -q dv/model`) |
| `test_sgr.py` | Self-tests of the training model and its accuracy bounds |
| `test_store.py` | Self-tests of the state store across mode changes |
| `scan.py` | Spectrum scan: forward solves of the delay rows 8 and up, binary32 results, bin sums and the memory image |
| `dump.py` | Memory images of the weight dump and the state dump |
| `test_scan.py`, `test_dump.py` | Self-tests of the scan and dump models and of the Capon scenario |

## Scenarios

A scenario is a JSON file in `dv/tests/cases`. Every mode starts with its tables loaded into the shadow bank, PREPARE, its weights, WCOMMIT, and COMMIT with TABLE_SWAP. The first mode is configured before ENABLE is set, so frame 0 is already in the new generation.

| Key | Meaning |
| --- | --- |
| `seed` | Seed of every random draw |
| `sink` | `full` keeps tready high; `random` allows backpressure (only where P >= 4) |
| `segments` | Modes in order: `n`, `k`, `m`, `p`, optional `r` and `train`, `frames` (at least 16 unless last), `weights`, `cal`, `cal_set`, `commit` (beams committed at the mode start, all by default), `swap` (default true), `signal`, `skips`, `prepare_at`, `shadow_locked`, `command`, `sdump_abort`, `layout_read`, `soft_reset` |
| `weights` | `unity` (beam b takes element b mod N at 0x50001000), `random` (every EXP, parts up to 1.5/N, each bin with one weight at EXP 0 and both mantissa extremes and one at EXP 15), `steer`, `loud` (parts near +-2, mantissas at both extremes), or a list with one kind per beam |
| `cal` | `unity` or `random` (gain within 10 %, phase within 30 degrees) |
| `cal_set` | Coefficients forced after `cal`: `value` as `[re, im]` for the listed `bins` and `elements` (all by default), for example `[0, 0]` to mute an element or zero a bin |
| `signal` | `kind` (`noise`, `mix`, `ramp`), `rms` per part, `common` (rms of one source seen alike by every element), `tones` with `freq` in cycles per sample, `amp`, `angle` and `start` (first frame of the segment with the tone) |
| `skips` | Training frames of the segment that the block skips, from its third selected frame on (default 0) |
| `prepare_at` | Paused frame of the previous segment at which this mode is loaded and prepared, so that its first frame only waits for COMMIT |
| `shadow_locked` | After PREPARE, write MODE0 and MODE1, expect PSLVERR and read the prepared values back |
| `command` | `commit` enters the mode with a COMMIT that has no PREPARE before it, and `prepare_commit` with PREPARE and COMMIT in one write, also after the PREPARE of `prepare_at`, whose weight commit it drops. The weights are written after the command |
| `sdump_abort` | A state dump (`name`, `base`) started at the `prepare_at` frame once training has settled, which the PREPARE aborts, with `in_burst` once a burst is in flight. The beats it wrote are checked against the model's image |
| `layout_read` | Also read the weight table while LAYOUT_READY is low (see below) |
| `commits` | Host weight commits: `frame`, `beams`, `weights` |
| `lead` | Junk beats per lane ahead of the first frame sync |
| `sync_faults` | Flipped tuser bits: `frame`, `snapshot`, `column`, `lanes` |
| `sync_errors` | Expected SYNC_ERR_CNT, checked against the model |
| `illegal` | Mode commands before the first mode, each with the reason `code` the model must give |
| `rejects` | Mode commands at a paused frame, each with its `code` |
| `bad_writes` | Weight writes after the first WCOMMIT (`beam`, `bin`, `element`) |
| `shadow_busy` | Paused frames at which prototype and calibration writes must fail |
| `readback` | Read the shadow tables back at the end |
| `lambda` | LAMBDA written before ENABLE (0xFF00 when absent) |
| `train_en` | CTRL.TRAIN_EN at ENABLE (set by default when a segment trains) |
| `train_en_at`, `lambda_at` | `frame` and `value`: TRAIN_EN or LAMBDA changed at a paused frame once training has settled |
| `state_readback` | State of `bins` read at the end. `full` reads all 16 x 16 entries of a bin, otherwise rows and columns below N; `probe` adds entries outside N and K and a refused write |
| `state_reads` | The same at a paused `frame`, after training has settled |
| `busy_reads` | At a paused `frame` whose previous frame is selected: wait for half of its rows, check TRAIN_BUSY and a state read that answers PSLVERR |
| `row_rate` | At a paused `frame` whose previous frame is selected: time the rows of that frame from TRAIN_ROW_CNT |
| `train_skips` | `min` and `max`: the skip count of the last segment is read from TRAIN_SKIP_CNT at the end |
| `float_check` | `bins` (also in `state_readback`) whose factor is compared with the float64 weighted factor |
| `table_probes` | Paused frames at which tables 6 and 7 are written and read, and the shadow tables read and written while a change is in flight. Every access answers PSLVERR |
| `realign` | `frame`: the testbench resets the block once lane 0 has taken the sync beat of this frame and before any lane takes that of the next frame, and the source runs on. The model also computes the output of a block configured as at ENABLE that starts at the next frame (`rtx<l>.txt`). Only one mode without training, refreshes, jobs, pauses, commits, sync faults or lead beats, with at least 16 frames on each side |

Every lane file has an `F <frame>` line for every frame, also where the lane carries no element in that frame's mode. `meta.txt` also gives `rx<l>_count`, `sink`, `segments` and one `segment<i> <first frame> <N> <K> <M> <P>` line per mode. With `realign` it adds `realign_frame`, `rtx<l>_count`, and the IN_FRAME_CNT and OUT_FRAME_CNT of the restarted block as `realign_in_frames` and `realign_out_frames`.

A segment with `soft_reset` keeps the mode of the segment before it. At the pause before its first frame the host waits 2,000 clocks, writes CTRL.SOFT_RESET and waits for SRST_BUSY to fall, and the source then sends the segment from a frame sync. The model starts a new segment of the same mode and tables with zero filter history, a swept store, and frame, selection and boundary counts from 0. The last 15 output frames of the segment before it are lost with the datapath. No refresh, scan or dump may run at the reset.

The illegal scenario soft-resets the block after every PREPARE that is taken, so each check starts from a state with nothing prepared.

At a PREPARE the model moves every beam to the bank of the valid beams. With valid beams in both banks it moves them all to bank 0 and keeps LAYOUT_READY low for three frames, and in that time weight writes and WCOMMIT answer PSLVERR. Such a PREPARE must come at a `prepare_at` frame. The vector writer tries the refused writes there and writes the new mode's weights at its COMMIT, once LAYOUT_READY reads 1.

## Training

A frame is selected when its index f since the mode start has `f mod R = 0`, its mode has TRAIN set and CTRL.TRAIN_EN is set when the model takes the frame. Each selected frame that is not skipped trains every bin once with the calibrated samples X' and the LAMBDA in force, through `sgr.TrainState`. The store holds the mode of the newest frame taken, so a mode change sweeps the state into the new layout whether or not the new mode trains a row, and a scan, a state dump or a state read in a mode that has trained nothing sees the swept state (`IbModel.store_segment` gives the segment). Rows of the old mode that were still in a training buffer when the new mode's first frame arrived may be dropped, so TRAIN_ROW_CNT after any change is checked as a range, with the last two trained frames of every mode but the last allowed to drop.

Skips depend on timing. The model follows the rule of the specification: skipped frames are consecutive selected frames, starting with the third selected frame after a mode start or a soft reset. A scenario either states the count per segment (`skips`) or gives a range (`train_skips`). With a range, the host program reads TRAIN_SKIP_CNT first and every later read that depends on the count carries one expected value per count in the range. Only the count comes from the block, never the state. The scenarios of `top_train_mode_change`, `top_train_skip` and `top_train_soft_reset` take the count from the block.

`top_train_skip` needs at least one skip. Its second mode (N = 2, K = 16, P = 1, R = 10) selects a frame every 80 clocks, so the third selected frame arrives 160 clocks after the first. By then both buffers are still full, because the array must first retire the rows of the first mode (N = 16) that it holds and then take the 16 rows of the first frame. A block that retires those rows within about 80 clocks would not skip, and the test would report it.

Training must be quiet before the host reads state or changes LAMBDA or TRAIN_EN. At the end of a scenario the host clears TRAIN_EN and polls STATUS.TRAIN_BUSY until it reads 0. At a paused frame it first waits 2,000 clocks, so that every frame before the pause has left calibration and been selected or not under the old settings, and then polls TRAIN_BUSY.

The top-level soft reset test (`+test=soft_reset`) restarts the stream at frame 0 after the reset, and the store is swept by the reset. The state at the end is therefore the state of one run over all frames, with the skip count taken from the block. TRAIN_ROW_CNT is not checked there, because rows in flight at the reset may or may not count.

## Host program

`host.txt` holds one operation a line. Addresses and data are hexadecimal, and counts and clocks decimal.

| Operation | Meaning |
| --- | --- |
| `W a d`, `WE a d` | Write, expecting OKAY or PSLVERR |
| `R a d m` | Read and compare under mask m |
| `RE a` | Read expecting PSLVERR and zero data |
| `RR a lo hi` | Read expecting a value from lo to hi |
| `RV a m d0 d1 ...` | Read and compare with the value for the skip count that `SKIPS` found |
| `SKIPS lo hi` | Read TRAIN_SKIP_CNT, which must lie from lo to hi |
| `POLL a d m c`, `POLLGE a d c` | Read until equal under mask, or until at least d, for at most c clocks |
| `ROWRATE t r c T` | Poll TRAIN_ROW_CNT up to t while the r rows of the paused frame retire, print the clocks per row (a line starting `TRAIN RATE`) and fail above T |
| `TIME s` | Note the clock count under slot s (slot 0 at ENABLE starts the long-run figure of `ROWRATE`) |
| `FCHECK` | Rebuild U^H D U 2^e of the bins in `float.txt` from the state words read and compare with the float64 factor |
| `IDLE c`, `AT f`, `END` | Wait c clocks, pause the source before frame f, end of the traffic |

The float64 check of `top_train_n2_k128` uses the bound of `doc/architecture.rst` (section Training, Accuracy): the lambda-weighted sum of the per-row bounds that `test_sgr.row_bound` computes, accumulated over the rows of each checked bin. Its signal has a strong source common to both elements, so that the first row of no bin drives u out of range, which the bound does not cover.

## Scan and dump images

The scan model loads each bin with `slv.load`, runs `slv.forward` for the steering vector of every direction and converts `r = rcp(s)` with the bin's exponent e_k to binary32. Register values go in as the host writes them: delays are signed taus with LSB 2^-16, `fc_fs` is the signed FC_FS value, and `eps` and `floor` are EPS and S_FLOOR. A memory image is a dict from beat address (byte address divided by 16) to the 128-bit beat, word 0 in bits 31:0. Bases are byte addresses, as in SCAN_BASE, WDUMP_BASE and SDUMP_BASE.

| Function | Arguments | Returns |
| --- | --- | --- |
| `scan.spectrum` | `state`, `delays` (D rows of N taus), `fc_fs`, `eps`, `floor`, optional `bins` | uint32 array (D, K) of P(d, k) |
| `scan.bin_words` | `state`, `k`, `steering` from `scan.steering_rows(delays, fc_fs, K)`, `eps`, `floor` | list of D words of bin k |
| `scan.bin_results` | as `bin_words` | list of D tuples `(r, zero, e_k)`, the `ib_scn_res_t` fields |
| `scan.binary32` | `r` as `(man, x)`, `e_k`, `zero` | one word |
| `scan.sums` | words (D, K) | uint32 array (D) of S(d) |
| `scan.image` | words (D, K), `base`, `summed` | memory image of the scan's writes |
| `scan.jobs` | `base`, `bins`, `dirs`, `summed` | writer jobs `(beat address, beats)` in order |
| `scan.model_scan` | `model` (an `IbModel`), `last_dir`, `base`, `summed`, optional `state` | `(words, image)` for the mode in use |
| `scan.as_float` | words | the same array viewed as float32 |
| `dump.weight_image` | `weights` (M entries of (K, N, 3) ints (re, im, EXP) or None for a beam that is not valid), `n`, `k`, `m`, `base` | memory image of the weight dump |
| `dump.state_image` | `state`, `base`, optional `n`, `k` | memory image of the state dump |
| `dump.weight_job`, `dump.state_job` | `base` and the mode sizes | `(beat address, beats)` |
| `dump.state_beat_index` | `n`, `k`, `j`, `i` | beat of entry (k, j, i) within the dump |
| `dump.unpack`, `dump.weights_of_words` | a memory read back | words, and weights (M, K, N, 3) |

`state` is an `sgr.TrainState` such as `IbModel.train_state()` returns. For a scan whose groups loaded different states (training went on between groups), `state` can be a list with one state per group of 16 bins. A refresh that takes the array in mid-group makes the group reload, and the frames that trained in between reach only the items after the break. Tests that need bit-exact results across such a break keep CTRL.TRAIN_EN clear during the scan. `model_scan` takes the delay rows, FC_FS, EPS and S_FLOOR from the model, so it must be called with the registers as they were at the scan's start.

The weights of a weight dump are those the engine reads after the commit, as `IbModel.frame` records them per frame (`segment.weights`). A state dump shows the state table, so `state_image(model.train_state(), base)` is the expected image once training is quiet.

## Capon scenario

`mvdr.capon(rows, steer, lam, load)` gives the float64 spectrum 1/(a^H R^-1 a) for snapshots `rows` (F, N) and steering vectors `steer` (D, N), with R the lambda-weighted sum of x x^H plus `load` I and no 1/F, as the array accumulates it. `mvdr.peaks(values, count)` returns the indices of the local maxima of a spectrum, largest first.

`mvdr.thesis_scenario(seed)` returns the scenario of "Digital Hardware Aspects of Multiantenna Algorithms" (Capon beamformer part) as block stimulus, a `mvdr.Thesis`. Two uncorrelated sources at 60 and 120 degrees from the axis of a four-element line array fill the band of one bin at 10 dB SNR against the noise in that band, and the spacing is half a wavelength at that bin's frequency. Every analysis frame trains, so the 120 frames are the 120 snapshots.

| Field | Value |
| --- | --- |
| `n`, `k`, `m`, `p`, `r` | Mode: 4, 16, 1, 12, 1 with TRAIN set (P = 12 is the smallest that rule 10 allows at R = 1) |
| `lam` | LAMBDA register, 0xFFFF |
| `fc_fs` | FC_FS register, 4.0 |
| `bin` | Bin of the sources, 2 |
| `frames`, `samples` | 120 frames, input (960, 4, 2) as Q1.15 (re, im) integers, element n on lane n |
| `delays`, `angles` | Delay rows 8 to 188 (181 rows of 4 taus, LSB 2^-16) for 0 to 180 degrees |

The host loads the project's prototype for K = 16 and unity calibration, keeps UPDATE_PERIOD at 0, leaves EPS and S_FLOOR at reset, trains the 120 frames, clears TRAIN_EN and waits for TRAIN_BUSY low, and scans with LAST_DIR = 180 and SUM_BINS = 0. The expected words come from `scan.model_scan`, and the spectrum to check is column `bin` of the results. `mvdr.thesis_rows(scenario)` gives the calibrated samples X' (120, 4) of that bin as complex LSBs, the same as `model.spectrum()[:120, :, bin]` read as re + j im. `mvdr.thesis_reference(scenario, rows, eps, floor)` gives the float64 spectrum of those rows with the block's forgetting and loading, in the units of the scan results, and `mvdr.peak_angles(scenario, values)` the angles of its two largest peaks. The model test `test_thesis_peaks` (`make model-test`) finds the binary32 peaks at the float64 peaks on three seeds, and the levels agree within 0.0002 dB.
