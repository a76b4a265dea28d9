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

The interface specification, the microarchitecture, the design review, the
test plan and the sign-off results are in `doc/`, whose index also lists the
folders of the repository.

## Features

These work at the top level and are covered by its tests:

- APB4 register file with eight code profiles, four queue rings, interrupts
  and an AMBA Q-Channel that grants quiescence only when the core is idle.
- Descriptor fetch on four strict-priority queues with per-queue in-order
  status records (up to four status writes of a queue in flight), abort,
  descriptor checks with a reason code, and a queue error state with drain
  and restart.
- AXI4 64-bit manager with eight reads outstanding, unaligned buffers, bursts
  split at 4 KB, and status records written only after their data.
- ENCODE and RELEASE: systematic encoding with the generator computed at job
  setup, shortening, the n = 256 extension and puncturing.
- DECODE on the hard path: syndromes, errors-and-erasures Berlekamp-Massey,
  Chien search and Forney at one symbol per cycle, with the failure rules of
  the specification.
- DECODE on the soft path, for words that fail hard under policy 1 and for
  every word under policy 2: a soft queue served by queue priority, the
  stable counting sort into the Newton order, the erasure decoder on 32
  lanes, the time-domain modified Berlekamp-Massey engine with every GMD
  attempt in one pass, and selection by generalized distance under the
  profile's acceptance limit with a syndrome check before any write.
- A soft queue that moves a more urgent word into the soft engine's head
  register in place of an offered word that has not been taken (give-way).
- A clock gate of its own for the soft engine, open only while a word waits
  or a pass runs, and operand isolation of the Forney stage. The isolation
  has no test of its own and shows only in the toggle count (test plan,
  section Requirements and their top-level tests).
- 16 contexts with claims at acceptance, parking on a failed soft decision
  (FAILED_PARKED), RESUME by compare-and-set with the context's profile copy,
  software release, expiry by timeout with its interrupt, and timers that
  stop while the Q-Channel has the clock stopped.
- RESUME continues its context's last pass from banks of starting values,
  body state and head parts, and its result equals a fresh DECODE with PARK
  of the combined word, with the soft decision in the RESUME order. With
  policy 0 or 1 the hard decision of the combined word runs beside that pass
  and completes the job when it succeeds. Its symbols go into its context's
  slot of the word store at the input rate, and its request waits in the soft
  queue like a word that failed hard, so jobs behind it on the input stream
  never wait for its pass.
- A claim on a context whose owner's status record may already be in memory
  waits until the park or free that the record announces has happened, so
  software can name the context again as soon as it reads the record.
- A build with two soft engines (`ENGINES=2`), each with its own clock gate,
  contexts pinned to engine c mod 2, a soft queue with one head register per
  engine, per-engine hard verdicts for RESUMEs and an output arbiter. It
  passes its own top-level suite and meets its latency and capacity figures,
  but it is not the shipped build, because its context banks take 81 SRAM
  macros against 48 (see Two soft engines). The read-only `CONFIG` register
  gives the engine count.

## Running the tests

The test command is `.ci/run`. It checks the tools, installs pinned galois,
reedsolo and NumPy with their dependencies in a virtual environment in
`build/venv`, then starts the stages `make lint`, `test`, `elab`, `formal`
and `mutants` side by side and `make coverage` once the test stage has ended.
Each stage writes its log to `build/ci/<stage>.log`, and the run ends with
the start, time and result of every stage. A failure in any stage fails the
run. On this machine, with nothing else running, a clean clone of commit
e74534e with an empty HOME passed in 993 s with 179 tests and one known
failing (venv 17 s, and from 17 s on lint 501 s, test 968 s, elab 685 s,
formal 924 s and mutants 448 s side by side, then coverage 4 s). The
test plan, section Running the tests, describes the schedule. You can also
run one part on its own, as below. Pass `PYTHON=<python>` to use another
environment with the same packages.

The design is built with one soft engine unless you pass `ENGINES=2`, which
sets `BTH_SOFT_ENGINES` and keeps its objects and test folders apart
(`build/top-e2`, for example), so both builds can exist side by side. `make
lint` and `make elab` always check both engine counts.

| Make target | Runs | In CI |
|---|---|---|
| `make test` | every unit test and top-level test, the top-level tests of `TOP_TESTS_ENGINES2` on the two-engine build, `make perf-toggle`, and the model checks of `make test-models`, which count as one test | yes |
| `make test-<unit>`, `make test-top TESTS=<test>` | one unit test, or the named top-level tests | in `make test` |
| `make perf-hard`, `perf-soft`, `perf-resume`, `perf-toggle` | one performance test | in `make test` |
| `make perf-capacity` | the soft path's rate with one and then two soft engines, 100 RS(255,223) words at the use-case-1 channel point under policy 2 with `ACCEPT` at 0x1FFF, at least 0.95 symbols per cycle with two and no target for one | in `make test`, as `perf_capacity` on each build |
| `make lint`, `make elab` | lint and elaboration checks | yes |
| `make formal` | SymbiYosys proofs, side by side, 637 s in the clean run of commit 43344fa, nearly all of it `cmdq_order` | yes |
| `make mutants`, `make mutant-eqy` | mutant table with its eqy proofs, the proofs alone | `make mutants` only |
| `make coverage` | line, branch and cover point report | yes |
| `make model-figures` | figures of the reference and algorithm models that the documents quote (the attempt search, hard decisions with check symbols held back, and the soft decision on BPSK channel words of RS(255,223) at five Es/N0 points), about two minutes on two cores | no |
| `make synth`, `make gl` | synthesis and gate-level runs of the whole block | no |
| `make pnr`, `make pnr PNR_TOP=<unit>` | every layout of `PNR_LAYOUTS`, unit by unit (see Layout), or one layout | no |
| `make gl-layout PNR_TOP=<unit>` | the unit's own test on the final netlist of its layout | no |
| `make synth-report`, `make pnr-report` | tables of the synthesis figures and of the layouts of `PNR_LAYOUTS`, from the work folders in `build/` | no |

## Release 1.0

Release 1.0 is the design whose `VERSION` register reads 0x00010000. The
test plan, section Requirements and their top-level tests, lists every
feature of the requirements with the top-level tests that cover it, and the
cases that no top-level test runs.

The table gives every target of the requirements with its figure. The figures
are those of the clean `.ci/run` of commit 0017e0b at seed 1, which runs every
make target named in the table except `make model-figures`, `make synth`,
`make pnr` and `make gl`. The toggle figures of seeds 2 and 3 were taken on
commit 3418c9b, whose RTL is the same. The CI run time is also given for
commit 43344fa, whose RTL and testbench are the same. The synthesis, layout
and gate-level figures are from the Sign-off document in `doc/`. The test
plan, section Unit and test-plan figures, gives the budgets of the units.

| Target | Required | Measured | Make target |
|---|---|---|---|
| Hard throughput, 200 back-to-back RS(255,223), 40-cycle memory | >= 0.95 symbols per cycle | 0.991 (51,000 symbols in 51,450 cycles) | `make perf-hard` |
| Short-code rate, 200 back-to-back DECODE jobs of one profile, 40-cycle memory | <= max(n, 2(d-1)+16, 32) cycles per word | Missed by every code with n >= L - 2, where L is the limit, and met by every code with n <= L - 3, over 25 codes at seeds 1 and 2. At seed 1, RS(30,28) takes 32.045 cycles per word against 32, RS(34,24) 36.170 against 36, RS(46,30) 48.265 against 48, RS(78,46) 80.495 against 80 and RS(64,48) 66.315 against 64, while RS(29,27) at 31.090, RS(33,23) at 35.165, RS(45,29) at 47.045 and RS(77,45) at 79.150 meet theirs. Commit 3fb95de. The test plan, section Performance, gives every code (see Known issues) | `make test-top TESTS=top_short_codes` |
| Soft decision of a worst-case RS(255,223), last symbol in to decision | <= 1,200 cycles | 817 cycles at most from the last read beat to the first `o_awvalid`, and 723 from the last symbol into `bth_syn` to the decision, over ten words of five profiles, interleaved. The second word of a queued pair takes at most 998 cycles to the first `o_awvalid` and 902 to the decision, against its limit of 2,400. Commit 1353334 at seed 1 | `make perf-soft` |
| Resume with 8 more check symbols of RS(255,223) | <= 300 cycles | 263 and 265 cycles when the soft decision stands, 231 and 231 when the hard path corrects | `make perf-resume` |
| Flop toggles per symbol, error-free words against all soft at Es/N0 = 5.0 dB | <= 20% | 18.0% (216.8 against 1,203.5) at seed 1, 18.7% at seed 2 and 18.8% at seed 3 (test plan, section Performance), and 69.9% against policy 2 on error-free words at each seed | `make perf-toggle`, with `SEED=2` and `SEED=3` |
| Soft-path enables on error-free traffic | never rise | never raised over 200 words | `make perf-toggle` |
| Attempts equal to reedsolo with the least reliable positions erased | every attempt | 395 attempts of 32 soft passes, 189 with a codeword | `make test-top TESTS=top_soft_attempts` |
| Pattern with 2e+s < d at some attempt corrected | every word | 15 of 28 words with errors on the most reliable positions, missed (see Known issues) | `make test-top TESTS=top_soft_correct` |
| Pattern with 2e+s < d at some attempt corrected, BPSK channel words | every word | RS(255,223) at Es/N0 = 4.2 to 5.4 dB, 2,000 words a point: 0 of 6,938 such words with `ACCEPT` at its reset value and 6,186 of 6,938 with `ACCEPT` at 0x1FFF. At the top level, RS(255,223) and RS(255,239): 44 of 55 words (44 of 48 at 0x1FFF, 0 of 7 at reset). Missed (see Known issues) | `make model-figures`, `make test-top TESTS=top_soft_channel` |
| Output equal to the model, bit for bit | every job | every status record and `DST` byte of every top-level test | `make test` |
| Resume equal to a fresh decode of the combined word | every RESUME | every RESUME of the RESUME tests | `make test` |
| Codewords equal to reedsolo, punctured subsets as configured | every job | 24 ENCODE jobs of random profiles | `make test-top TESTS=top_encode` |
| Coding gain, frame error rate | no figure given | RS(255,223) on BPSK at 4.2, 4.5, 4.8, 5.1 and 5.4 dB: hard path 0.861, 0.563, 0.219, 0.064, 0.007; policy 1 with `ACCEPT` at 0x1FFF 0.841, 0.529, 0.174, 0.039, 0.002; soft decision alone 0.912, 0.665, 0.263, 0.062, 0.005 | `make model-figures` |
| Clock of IHP SG13G2 | 64 MHz, no negative setup slack | +3.913 ns worst setup slack at the slow corner, before placement, on commit daac830 (from a queue RAM of `bth_sel`), and +2.303 ns on the release RTL. Every passing layout has positive setup slack at both corners (see Layout) | `make synth` |
| Layout, every net routed, no router DRC, no negative setup or hold slack at both corners | every unit or the whole block, through `make pnr` | missed. `make pnr` lays out the block unit by unit in 31 layouts, and 29 of them pass on the current RTL and settings. `bth_gmd` failed in clock tree synthesis with -3.834 ns of setup slack after placement and hold repair stopped at its buffer limit, and `bth_newt` has not been run since its settings changed (see Layout) | `make pnr` |
| Area | no figure given | 10,638,742 um^2 in synthesis, 474,709 cells, 53,349 flops and 48 SRAM macros on the release RTL, against 10,956,608 um^2, 538,030 cells, 63,853 flops and 36 macros before the soft queue kept its payload in RAM (commit 3fea2d0) | `make synth` |
| Netlist passes one top-level test and leaves reset from X with every control output known | both | both, on the netlist of commit b6c719f at one soft engine (473,871 cells, `make synth` on commit b6c719f, `make gl` on commit 8ef6d47, whose RTL is the same): `top_smoke` and three reset and Q-Channel tests pass, and every control output is known and at its reset value from the first reset edge. The RTL since moved the gate enable and pass count of `bth_soft` into the leaf `bth_soft_pass`. A Yosys equivalence check of the old and new `bth_soft` with the units as black boxes, which is not in the repository, proved every output equal, and `make gl` has not run on the new netlist. The release RTL passed the same runs (Sign-off document) | `make gl` |
| Line and branch coverage, test plan cover points | >= 90% each, every point | 99.2% of lines (3,777 of 3,806), 99.3% of branches (1,501 of 1,511), 38 of 38 points | `make coverage` |
| Mutants, 30 one-line faults | every mutant killed or proved equivalent, at most 2 waived | 50 rows, 25 control and 25 datapath. 48 killed, M010 and M011 proved equivalent by eqy, none waived | `make mutants` |
| Proofs (order, ownership, Q-Channel, pass bound, field tables) | each proved | 5 of 5 pass. The pass bound is proved unbounded by abc pdr at d-1 = 4, 8 steps and 11 cycles | `make formal` |
| CI run time once every unit runs at the top level | about half an hour | 993 s on a clean clone of commit e74534e with an empty HOME, 179 tests passed and `top_short_codes` known failing, with the machine to itself (lint 501 s, test 968 s, elab 685 s, formal 924 s and mutants 448 s side by side, 56 rows killed, coverage 99.5% of lines and 99.4% of branches). Earlier, 1,013 s on a clean clone of commit 139f3ff with an empty HOME, 180 tests passed (`top_short_codes` known failing), with the machine to itself. There, lint took 490 s, test 986 s, elab 676 s, formal 999 s and mutants 435 s side by side, with 56 rows killed, M010 and M011 proved equivalent and M058 waived, and coverage gave 99.5% of lines and 99.4% of branches, with a toggle ratio of 18.0%. Earlier, 579 s on a clean clone of commit ed5a853, 104 tests passed, on a machine shared with `make gl`. Earlier, 654 s for commit 43344fa with the machine to itself, 99 tests (661 s for commit 0017e0b, whose RTL and testbench are the same) | `.ci/run` |

## Layout

`bth_top` has 474,113 cells in synthesis, far past the 40,000 cells up to
which the requirements ask for a whole layout, so the block is laid out unit
by unit. A flat layout of the whole block, which plain `make pnr` ran until
commit 0419c63, stopped in global route with congestion (GRT-0116) after 7.4
hours. Plain `make pnr` now runs the 31 layouts of `PNR_LAYOUTS` in the
Makefile through the OpenROAD flow, all from one configuration
(`syn/config.mk`) and one SDC (`syn/constraints.sdc`). Each layout has its
ports on the die edge with the port budgets of the SDC. A unit still past
40,000 cells is laid out at the reduced size, with its largest children as
hard blocks from their own layouts, or both (`bth_dma` takes blocks at full
size, `bth_sel` and `bth_gmd` at the reduced size). The Sign-off document in `doc/`, section Layout, gives the flow
settings with their reasons, the modules of each layout and the hierarchical
floorplans.

`make pnr` runs two layouts at a time (`PNR_JOBS`), with the cores shared
out between them (`PNR_CORES`), the longest first, and writes the abstract
of a child before the parent that takes it as a block starts. A layout
passes when every signal net is routed, the detailed router leaves no
violation and no antenna violation, and setup and hold slack are positive at
the slow and fast corners. After a failed layout `make pnr` goes on with
every layout that does not need it. It then prints the table of
`make pnr-report` and fails unless every layout passes and every module of
`rtl/bth.f` sits in a passing layout. The two exceptions are `bth_top` and
`bth_soft`, which join units. `bth_soft` holds only instances and wiring,
and `bth_top` holds besides these only the OR of the unit busy flags and the
force term of its clock gate, which `make synth` times with the whole block.
The output of each layout goes to `build/pnr/<unit>[-reduced]/pnr.log`. A
second `make pnr` keeps every passing layout that is newer than every file
of `rtl/` and `syn/`, and runs the others again. The recorded run times of
the 30 layouts other than `bth_gmd`, which has no finished run, add up to
about 26 hours of flow on four threads, or about 13 hours at two at a time.

`make pnr PNR_TOP=<unit>`, with `SIZE=reduced` for the reduced size, runs
one layout and fails when it misses. A parent needs the layouts and
abstracts of its children first (`make pnr-abstract PNR_TOP=<child>`).
`make pnr-report` prints the table of the layouts of `PNR_LAYOUTS` from
their work folders in `build/`, and for every module of `rtl/bth.f` the
passing layouts that contain it.

Plain `make pnr` does not pass yet, and it has not been run from start to
end in one go. The Sign-off document, section Layouts of this release, gives
each of the 31 layouts with its figures and commit. Of these, 29 pass on the
current RTL and flow settings. The layouts of `bth_gmd_tail`,
`bth_gmd_body`, `bth_ctx_resume`, `bth_ctx`, `bth_hdd`, `bth_sort_queue`,
`bth_regs`, `bth_soft_pass` and `bth_soft_out` were run for this change on
commits 0419c63 to 8ed22f8. The other 20 were run earlier, and their
netlists from `make synth` and the flow settings that act on them are the
same today. Two layouts do not pass:

- `bth_gmd` at the reduced size failed in clock tree synthesis (see Known
  issues).
- `bth_newt` at the reduced size passed on commit cc2ed7c, before the hold
  repair got its higher buffer limit and before its core margin was made
  that of every other unit, so that pass does not count, and it has not been
  run again.

So 54 of the 56 modules of `rtl/bth.f` other than `bth_top` and `bth_soft`
sit in a passing layout, and `bth_gmd` and `bth_newt` do not. Fourteen of
the 54 are laid out at the reduced size only: `bth_hdd` with its five
submodules (`bth_ws_reader`, `bth_hdd_resume`, `bth_hdd_bm`,
`bth_hdd_chien` and `bth_hdd_out`), `bth_gmd_tail`, `bth_gmd_body`,
`bth_gmd_body_step`, `bth_gmd_bank`, `bth_sel`, `bth_sel_score`,
`bth_sel_fix` and `bth_gf_inv`. `make synth` passes on commit daac830, whose
RTL is the current one (474,113 cells, +3.913 ns worst setup slack at
the slow corner).

## Two soft engines

`make <target> ENGINES=2` builds the block with two soft engines. Context c
runs on engine c mod 2, a DECODE without `PARK` runs on the engine that holds
fewer passes, and `CONFIG` reads 2. The interface specification, section
Soft engines, gives the rules that software sees, and the architecture,
section Soft engines, the design. This build is not yet the shipped one,
because its context banks are not yet shared out between the engines (see
Known issues). `make test` runs the tests of `TOP_TESTS_ENGINES2` on it.

| Target | Required | Measured | Make target |
|---|---|---|---|
| Two worst-case RS(255,223) words that fail hard back to back, both engines idle | each at most 1,200 cycles from its last read beat to its first output write, the second at most 900 on the other engine | 818 and 814 cycles, the second word on engine 1 (999 for the second word with one engine, against its 2,400) | `make perf-soft ENGINES=2` |
| 100 back-to-back RS(255,223) words at the use-case-1 channel point, policy 2, 40-cycle memory | at least 0.95 symbols per cycle | 0.967, against 0.606 with one engine (0.967 and 0.960 at seeds 2 and 3 on commit 4abc1a9) | `make perf-capacity` |
| Resume with 8 more check symbols of RS(255,223) | at most 300 cycles | 259 to 264 cycles when the soft decision stands, 220 when the hard path corrects, the same at both engine counts | `make perf-resume ENGINES=2` |
| Clock of IHP SG13G2, before placement | 64 MHz, no negative setup slack | see the Sign-off document, section Soft engines. The soft queue alone misses at two engines by 0.297 ns with its port budgets (see Known issues) | `make synth ENGINES=2` |

The figures are those of the clean `.ci/run` of commit 330b4a7 at seed 1,
whose test stage runs `perf_soft`, `perf_resume` and `perf_capacity` on both
builds. At one engine the hard throughput stays 0.991 symbols per cycle and
the toggle ratio 18.0%.

## Known issues

- A RESUME reruns its tail row, up to 2(d-1) steps, instead of continuing it
  with the extra steps only, because the rerun gives the old checkpoints the
  new discrepancies that rescoring needs. The resume figure meets its target.
- The context banks of `bth_newt`, `bth_gmd` and `bth_sel` are not reset or
  cleared when a context is freed. Only a parked context, whose last pass
  wrote them, can be resumed, so stale contents are never read.
- The context banks take about 340 kbit of SRAM, counted from the depths and
  widths of the RTL's RAM instances (body state 192 kbit, head-root queue
  regions of 16 contexts 128 kbit, starting values 16 kbit, head-part
  summaries 4.5 kbit, 1 kbit = 1,024 bits). Their lane select adds about
  17,000 cells to `bth_newt`, estimated from `make synth TOP=bth_newt`.
- With `ACCEPT` at 0x1FFF a word that one attempt corrects can be decided for
  another codeword of lower generalized distance, so
  `make test-top TESTS=top_soft_correct` returns the word sent for 15 of its
  28 such words (its scenario generator prints the count). No decision rule
  can do better in every case, because every errors-and-erasures candidate
  meets 2e+s < d at its own attempt. The word written is a codeword with
  status CORRECTED_SOFT and equals the model's decision. The tests check
  every attempt against reedsolo and the decision against the model, and a
  reference-model test of the stronger claim runs as an expected failure.
- The soft queue's payload RAM of 24 entries of 378 bits is built from 12
  two-port macros of 64 words by 32 bits, whose area (631,000 um^2) is most
  of the queue's 713,072 um^2 in `make synth TOP=bth_sort_queue`.
- The queue's payload write port is busy in the cycle a RESUME arrives, and
  `bth_hdd` then takes no syndrome record. That makes a combinational path
  from the RESUME request of `bth_ctx_resume` to the record ready of
  `bth_hdd`, which `make elab` finds to be no loop.
- A RESUME's Horner run starts at its first new position, so with a MASK that
  names the first check position it takes 32 steps before its pass leaves
  `bth_ctx_resume`, against 8 for the last 8 positions of RS(255,223).
- `cov_soft_retry` (failed syndrome check in `bth_sel`) is hit only by the
  unit bench's tampered vectors, because the check fails only on a fault. In
  `make model-figures` no candidate of 41,086, from 5,000 words of random
  codes, half of them near the decoding radius and half drawn at random,
  passes the root count and then fails the check.
- Verilator 5.052 miscounts toggles of signals wider than 64 bits, so
  `make perf-toggle` uses a patched copy of its runtime header (test plan,
  section Performance). Toggle figures of earlier releases lack the fix.
- A RESUME that the hard path corrects still takes its soft pass, which
  `bth_sel` drops on the verdict. Its tag is freed at the status write and
  can be reissued during that pass, so verdicts reach `bth_sel` through a
  queue in pass order rather than a table by tag.
- `make pnr` fails. `bth_gmd` at the reduced size, with its body and tail
  as blocks, failed in clock tree synthesis on commit 3096e35. After
  placement its worst setup slack was -3.834 ns, on a path from the port
  `i_tail_ready` through the tail's `o_done` into the body's `i_start`,
  because each child spends its own share of the cycle behind the 4.0 ns
  port budget. A register between the tail's end and the body's start would
  mend it. After the clock tree was built, the glue flops spread over the
  die of 4,100.5 by 2,450.5 um had 2,383 hold violations, the worst
  -3.758 ns, and hold repair stopped at its buffer limit after 7,913
  buffers at -0.693 ns. This was the first run of `bth_gmd`, and no second
  has been made.
- `bth_newt` has no layout on the current flow settings. Its run of commit
  cc2ed7c passed with the hold repair's buffer limit of 20% and a core
  margin of 17.5 um, and it must run again (97 minutes on that run).
- The work folders of the layouts are not kept, so `make pnr-report` cannot
  print their rows and `make gl-layout` cannot run on their netlists until
  they are run again. Plain `make pnr` lays out every child before its
  parent, so one run of it holds every folder that a parent needs.
- A flat layout of the whole block stopped in global route with congestion
  (GRT-0116) after 7.4 hours on commit 0419c63, when it was what plain
  `make pnr` ran. `make pnr PNR_TOP=bth_top` still runs it.
- No foundry DRC deck and no LVS have been run on the merged GDS of any
  layout. The DRC figure of a layout is the detailed router's own count, and
  KLayout only merges the GDS. Timing is checked at the slow and fast corners
  only, and the gate-level runs of `make gl` and `make gl-layout` are
  zero-delay, without SDF.
- The platform lays the Metal2 and Metal4 tracks at a pitch of 0.42 um,
  while the technology LEF gives 0.48 um, the pitch of the cell sites. This
  probably causes most of the Metal2 violations of the first detailed-route
  iterations in every unit. A track script (`MAKE_TRACKS`) with the LEF
  pitches is a candidate fix, and every layout would have to be run again
  with it.
- A claim held behind its context's status write stops only its own queue,
  and it is picked again under strict priority. While higher-priority queues
  keep the accept stage busy, a held RESUME can therefore find its context
  expired under a short `CTX_TIMEOUT`. An abort does not withdraw a held
  claim, so a RESUME that wins its context in an aborting queue completes
  ABORTED and frees the context, as any claimed job of an aborted queue does.
- The hold rule of a claim exists twice, in `bth_ctx_table` and as a copy in
  `bth_cmdq_hold`, so that the accept stage never offers a claim that would
  be held. The ownership proof checks that the two agree.
- Under policy 0 or 1 a DECODE with `PARK` or a RESUME that holds back most
  check symbols is decided by the hard path with few checks, as the
  specification's rules say, and gets a wrong codeword for many words beyond
  its reach. In `make model-figures` a 12-error RS(255,223) word is
  miscorrected, and its context freed, in 866 of 1,000 trials with 30 check
  symbols held back, 377 with 28, 123 with 26 and 24 with 24. Use policy 2
  for a context whose first transmission holds back most check symbols.
- On BPSK channel words the reset `ACCEPT` limit of 15d (495 for
  RS(255,223)) accepts no candidate, because the word sent lies at a
  generalized distance of 2,150 to 3,090 at 4.2 to 5.4 dB, where most
  symbols' 4-bit reliabilities are below 15. With `ACCEPT` at 0x1FFF the
  decision passes over the word sent for 752 of the 6,938 words that an
  attempt corrects, each time for another codeword at a lower distance,
  mostly from the attempt with 30 erasures. The soft decision alone then has
  a higher frame error rate than the hard path below about 5 dB, and policy 1
  a lower one (`make model-figures`).
- The two-engine build keeps the context banks of all 16 contexts in each
  engine, so `make synth ENGINES=2` counts 81 SRAM macros against 48 at one
  engine. Both engines together must use no more macros than one engine
  (design review, finding 25), by half-width full-depth macros with two
  accesses a vector or one bank set shared through a port arbiter. Neither is
  built, and for this reason the shipped build has one engine and `VERSION`
  still reads 0x00010000.
- `make synth TOP=bth_sort_queue ENGINES=2` misses 64 MHz by 0.297 ns, on
  the path from the pass count input `i_passes`, with the 4 ns input budget
  of the SDC, through the engine choice to the read address of the payload
  RAM. In `bth_top` that input comes from a flop of `bth_soft_pass` in
  `bth_soft`. The queue at one engine has +4.156 ns.
- The two-engine build has no layout and no gate-level run. Its changed
  units (the soft queue, `bth_hdd`, `bth_ctx`, `bth_soft` and its arbiter)
  have not been laid out.
- Line and branch coverage and the cover points are measured on the
  one-engine build only. The two-engine runs of `make test` are built
  without coverage.
- `top_eng_failed_held` cannot fail on the gate term that finding 23 of the
  design review adds (a beat offered to the output arbiter), because each
  engine's `bth_sel` counts its buffered output beats in its busy, which
  also holds the gate open. Removing the term leaves the test passing.
- Mutant M058 of `bth_soft_pass` survives and is waived by reason: it joins two
  terms of the gate enable that the units' busy outputs also hold.
- The soft queue's rules let a younger word of a queue start before an older
  word of the same queue, when the older one waits untaken in a busy engine's
  head register or a stranded word goes back in the cycle the younger one
  arrives. Status records of a queue still follow descriptor order, so only
  latency is affected.
- The short-code rate rule of the specification, at most
  L = max(n, 2(d-1)+16, 32) cycles per word from the first descriptor read
  address to the last status write response of 200 back-to-back DECODE
  jobs, is missed by every code with n >= L - 2, and `top_short_codes` is
  known failing. This takes in every code where n sets L, the codes with
  n = L - 1 or L - 2 below a limit that the 32 term or 2(d-1)+16 sets, such
  as RS(30,28) and RS(31,29) against 32 or RS(46,30) and RS(47,31) against
  48, and, because d-1 is at most 32, every code with n >= 78. Each word
  takes n+1 cycles on the input stream (a header beat and n symbols), and the
  window adds its fill and drain, which took 206 to 323 cycles in every code
  of the test but RS(16,14) and RS(40,8): three memory latencies of
  40 cycles, the pipeline depth, and the Berlekamp-Massey stage and root
  search when the last word has errors. That is more than 200 cycles, so
  n + 1 >= L - 1 misses, and less than 400, so n <= L - 3 meets the rule.
  Taking the header beat off the input stream would still leave the codes
  with n = L - 1 and n = L missing. Figures are in the target table.
- Gate-level runs of `tb_top` leave out the link monitor, the soft idle
  monitor, the cover points and the probes of the latency, race and engine
  checks, because these read signals inside `bth_top` that a flattened
  netlist does not have. A scenario step that needs them fails on the
  netlist, so only the scenarios without such steps run there.
- When an abort sends `bth_sel` to its drain while its correction unit is
  still running, the drain can take the end beat before that unit is idle,
  and `bth_gmd` then starts the next pass and changes the starting row that
  the unit reads. The result of an aborted pass is discarded, so no output
  changes, but the unit's last reads of that pass see the next pass's row.
- Top-level tests listed in `dv/known_failing.txt` fail for the reason given
  there and do not fail CI, as long as every error is of the scope written
  before the reason (`rate` for missed throughput targets only, `any` for
  every error).
