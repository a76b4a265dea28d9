# Bethel-RS

Bethel-RS is a Reed-Solomon encoder and soft-decision decoder subsystem over
GF(2^8) for codes of 16 to 255 symbols, or 256 singly extended, with 2 to 32
check symbols. Software posts descriptors on four rings in memory. The block
fetches them over AXI4, encodes or decodes the buffers they name, writes the
results back and writes one status record per descriptor. It is written in
SystemVerilog for one clock of 64 MHz on IHP SG13G2.

```
             APB4                                  AXI4 64-bit manager
              |                                            |
         +----v-----+  config   +----------+  desc rd  +---v------+
 irq <---| bth_regs |---------->| bth_cmdq |<--------->|  bth_dma |
 Q-Ch <->|          |<----------|          |  status wr|          |
         +----------+  events   +----+-----+           +-+------+-+
                                     | jobs              |      ^ data wr
                                     v                   |      |
                          input stream (symbol, rel) <---+      |
                     +-----------+------------+                 |
                     v           v            v                 |
                 bth_enc      bth_syn     bth_ctx (word store,  |
                     |           |         16 contexts)         |
                     |        bth_hdd ------------------------->| hard result
                     |           | hard failure / policy        |
                     |        bth_sort -> bth_newt -> bth_gmd -> bth_sel
                     +----------------------------------------->| soft result
```

The specification is `doc/interface.rst`. The microarchitecture, the design
review and the test plan are in the same folder.

## Features

These work at the top level and are covered by its tests:

- APB4 register file with eight code profiles, four queue rings, interrupts
  and an AMBA Q-Channel that grants quiescence only when the core is idle.
- Descriptor fetch on four strict-priority queues with per-queue in-order
  status records, abort, descriptor checks with a reason code, and a queue
  error state with drain and restart.
- AXI4 64-bit manager with eight reads outstanding, unaligned buffers, bursts
  split at 4 KB, and status records written only after their data.
- ENCODE and RELEASE: systematic encoding with the generator computed at job
  setup, shortening, the n = 256 extension and puncturing.
- DECODE on the hard path: syndromes, errors-and-erasures Berlekamp-Massey,
  Chien search and Forney at one symbol per cycle, with the failure rules of
  the specification.

These units are built and pass their own testbenches, but are not yet
wired into `bth_top`: `bth_sort`, `bth_newt` and `bth_gmd` of the soft
engine. See the known issues.

## Running the tests

The test command is `.ci/run`. It checks the tools, makes a Python virtual
environment in `build/venv` with pinned galois, reedsolo and NumPy, runs

```
make lint test elab mutants
```

and ends with the time and result of each stage. A missing tool fails the
run before any stage starts.

You can also run one part, for example `make test-hdd`, `make test-top
TESTS=top_smoke` or `make perf-hard`. `make synth` and `make pnr` run
outside CI. Pass `PYTHON=<python>` to use another environment with the same
packages.

`make formal` is not part of CI yet. It takes about five minutes, and CI is
kept near ten minutes while the soft engine is not wired into `bth_top`. You
must run it by hand after any change to a unit that has a proof (`bth_cmdq`,
`bth_ctx`, the GF multiplier and inverter, `bth_gmd` and the Q-Channel of
`bth_regs`).

### Mutants

`make mutants` applies each row of `dv/mutants/table.tsv` to its own copy of
the RTL in `build/mutants`, builds the test named in the row and runs it. The
mutant is killed only when its test fails, which includes the testbench's
cycle watchdog. A mutant that does not build or that runs past its
wall-clock limit is not killed. A row leaves the table only when it no
longer builds or its line is gone, and the stage lists such rows.

Every test first runs once on the unchanged RTL. Its mutants then reuse the
baseline's vectors and Verilator runtime objects, and every model is compiled
with `-O0` (`MUTANT_OPT`), because the C++ compile takes far longer than the
run. The rows run on every core by default, and `MUTANT_JOBS` sets another
number.

A surviving mutant fails the stage unless `dv/mutants/waivers.tsv` holds a
row for it. A row either waives it with a reason, for at most two mutants,
or names an eqy setup that proves the mutant equivalent to the original.
The proof runs in the stage, and `make mutant-eqy` runs the proofs alone.
Rows M010 and M011 of `bth_enc` survive the encoder test and are proved
equivalent by `formal/eqy/bth_enc_m010.eqy` and `formal/eqy/bth_enc_m011.eqy`,
so no waiver is in use. Each proof starts both designs from the state after
one reset cycle.

Rows are drawn per unit once its tests pass, up to 30 rows in all. The draw
leaves the existing rows alone and appends the new ones, for example

```
python3 scripts/mutants_draw.py --unit sel --count 3 --dry-run
python3 scripts/mutants_draw.py --unit sel --count 3
```

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Hard-path throughput, 200 back-to-back RS(255,223), 40-cycle memory | >= 0.95 symbols per cycle | 0.985 symbols per cycle (51,000 symbols in 51,734 cycles) | `make perf-hard` |
| Hard decoder alone, 200 back-to-back RS(255,223) words | >= 0.95 symbols per cycle | 0.9961 symbols per cycle | `make test-hdd` |
| Synthesis of `bth_top` at 64 MHz, slow corner (1.08 V, 125 C), before placement | no negative setup slack | +4.196 ns worst setup slack, 120,637 cells, 2 SRAM macros | `make synth` |
| Soft pass of `bth_gmd` alone, worst-case RS(255,223) | part of the 1,200-cycle budget | 322 cycles from tail record to last body row | `make test-gmd` |
| Starting values of `bth_newt` alone, d-1 = 32 | part of the 1,200-cycle budget | 66 cycles | `make test-newt` |

The soft-decision latency (1,200 cycles), the resume latency (300 cycles)
and the toggle ratio (20%) are not measured yet, because the soft engine,
parking and the toggle count are not wired at the top level.

## Known issues

- The soft engine is not complete. `bth_sel` is not built, and `bth_sort`,
  `bth_newt` and `bth_gmd` are not wired into `bth_top`. A word that the hard
  path cannot correct completes as FAILED whatever the policy, and policy 2
  (soft always) takes the hard path.
- Parking and RESUME are not built. A DECODE with PARK claims its context and
  frees it at completion, so no context is ever parked and every RESUME
  completes CTX_NOT_FREE. `bth_gmd` has no state-bank save and load.
- The soft engine has no clock gate of its own yet, and the toggle count is
  not wired.
- The soft-latency, resume-latency and toggle figures are not measured.
- `make pnr` has not completed a layout of the design. A unit-level run of
  `bth_enc` reached global route with +3.05 ns slack but detailed route did
  not finish in the time allowed, and no gate-level simulation from X has run.
- `make coverage` is wired but not run in CI, and the 90% line and branch
  target is not measured.
- Back-to-back DECODE jobs of short codes miss the specification's rate rule
  (about 49 cycles per RS(16,14) word and 66.5 per RS(64,48) word against 32
  and 64), because each job pays its descriptor and status overheads.
- The hard path holds up to four words (syndromes, Berlekamp-Massey, Chien
  search and output), one more than the architecture planned, and its
  decision comes about 136 cycles after the last symbol of an RS(255,223)
  word against the 120 the soft-latency budget allows for it.
- With the test plan's reliability quantizer, a typical word's generalized
  distance is about 2,000 against Forney's bound of 15d = 495 for
  RS(255,223), so at the reset value of `ACCEPT` the soft path would accept
  almost nothing. The scale of the reliabilities or of the bound must be
  settled before the soft engine is wired in.
- Top-level tests listed in `dv/known_failing.txt` fail for the reason given
  there and do not fail CI.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `rtl/bth.f` lists the shipped build |
| `dv/unit/` | unit testbenches, one folder per unit |
| `dv/tb/`, `dv/model/`, `dv/tests/cases/` | top-level testbench, Python reference model, test cases |
| `dv/algo/` | bit-exact algorithm model of the soft engine, used by its unit testbenches |
| `dv/mutants/` | mutant table and waivers |
| `formal/` | SymbiYosys proofs, and eqy proofs of mutant equivalence in `formal/eqy/` |
| `syn/` | synthesis and layout setup for IHP SG13G2 |
| `doc/` | specification, architecture, design review and test plan |
| `sw/include/` | register header for software |
| `scripts/` | table generator, elaboration check, test runner and mutant scripts |
| `lint/` | Verilator waivers, each with its reason |
