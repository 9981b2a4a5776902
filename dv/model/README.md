# Reference model

The model is bit-exact with the main path of `doc/architecture.rst` at transaction level. It takes APB accesses and whole input frames, and gives the read data, the PSLVERR answers and every output sample. It does not count clocks, so anything that depends on timing is pinned by the host program: a command written while the source is paused before frame f applies to frame f, and the host polls status before an access whose outcome depends on how far the pipeline has drained.

| File | Contents |
| --- | --- |
| `fixed.py` | Integer arithmetic, FFT, analysis, calibration, beam weighting, synthesis, with block widths as parameters |
| `ib_model.py` | Registers, tables, mode and weight control, sync error counting, frames per mode |
| `reference.py` | The same chain in float64, and MVDR weights |
| `proto.py` | Prototype design, writes `dv/tests/cases/proto_k<K>.txt` |
| `vectors.py` | Scenario to `host.txt`, `rx<l>.txt`, `tx<e>.txt` and `meta.txt` |
| `study.py` | Wordlength study of `doc/wordlength.rst` |
| `test_model.py` | Self-tests (`python -m pytest -q dv/model`) |

## Scenarios

A scenario is a JSON file in `dv/tests/cases`. Every mode starts with its tables loaded into the shadow bank, PREPARE, its weights, WCOMMIT, and COMMIT with TABLE_SWAP. The first mode is configured before ENABLE is set, so frame 0 is already in the new generation.

| Key | Meaning |
| --- | --- |
| `seed` | Seed of every random draw |
| `sink` | `full` keeps tready high; `random` allows backpressure (only where P >= 4) |
| `segments` | Modes in order: `n`, `k`, `m`, `p`, optional `r` and `train`, `frames` (at least 16 unless last), `weights`, `cal`, `commit` (beams committed at the mode start, all by default), `swap` (default true), `signal` |
| `weights` | `unity` (beam b takes element b mod N), `random`, `steer`, `loud` (near full scale), or a list with one kind per beam |
| `cal` | `unity` or `random` (gain within 10 %, phase within 30 degrees) |
| `signal` | `kind` (`noise`, `mix`, `ramp`), `rms` per part, `tones` with `freq` in cycles per sample, `amp` and `angle` |
| `commits` | Host weight commits: `frame`, `beams`, `weights` |
| `lead` | Junk beats per lane ahead of the first frame sync |
| `sync_faults` | Flipped tuser bits: `frame`, `snapshot`, `column`, `lanes` |
| `sync_errors` | Expected SYNC_ERR_CNT, checked against the model |
| `illegal` | Mode commands before the first mode, each with the reason `code` the model must give |
| `rejects` | Mode commands at a paused frame, each with its `code` |
| `bad_writes` | Weight writes after the first WCOMMIT (`beam`, `bin`, `element`) |
| `shadow_busy` | Paused frames at which prototype and calibration writes must fail |
| `readback` | Read the shadow tables back at the end |

Every lane file has an `F <frame>` line for every frame, also where the lane carries no element in that frame's mode. `meta.txt` also gives `rx<l>_count`, `sink`, `segments` and one `segment<i> <first frame> <N> <K> <M> <P>` line per mode.

The illegal scenario soft-resets the block after every PREPARE that is taken, so each check starts from a state with nothing prepared.
