Bethel-RS Design Review
=======================

The architecture was reviewed before design work began, against the
requirements only, by working concrete cases through it. Every fault found
is listed below with the case that shows it and the change made. The last
column names the tests, proofs and runs that cover the case. A test or proof
marked as passing passed in the clean ``.ci/run`` of commit 0017e0b, whose
test stage also runs ``make test-models``, and a row that cites another run
names it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Twenty errors of reliability 5 in the first 20 tail places can only be
       corrected by the d-1 attempt, whose distance (about 530 against 15d =
       495) fails Forney's bound, while without a bound too many errors are
       never flagged.
     - high
     - Every candidate is accepted only when its distance is under the
       profile's acceptance limit (reset 15d, 0x1FFF always), and the d-1
       attempt only when no other candidate is. The specification states
       what each setting costs.
     - top_soft_accept_limit, top_soft_correct and top_soft_tail_wrong
       (pass)
   * - 2
     - A hard-corrected word's status is written before its last data burst,
       so software reads stale data, and a later SLVERR on that burst needs a
       second completion.
     - high
     - bth_dma forwards the single completion after the last write response
       with errors folded in, and ``CONS`` moves after the status write
       response.
     - top_data_write_err_last (passes), cmdq_order proof (passes)
   * - 3
     - A job waiting for the soft engine is completed by bth_cmdq on an
       abort, its tag is reused, and the soft pass later completes the new
       owner's tag.
     - high
     - bth_cmdq completes only descriptors it never issued. Aborts are
       broadcast per tag, issued jobs return their one completion as
       aborted, and tags are freed after the status write.
     - top_abort_hdd, top_abort_soft_queue, top_abort_soft_engine and
       top_ctx_abort, which aborts with contexts parked and with a RESUME in
       the soft engine (pass). top_abort_soft_behind, an abort in mid pass
       with another queue's word behind it, passes on commit 3418c9b
       (``make test-top TESTS=top_abort_soft_behind``).
   * - 4
     - A resume is accepted one cycle before its context expires, and the
       context is freed and taken by another queue while the resume waits.
     - high
     - A resume claims its context by compare-and-set in bth_ctx, an expiry
       or release in the same cycle wins, a busy context cannot be released,
       and the timers live in bth_ctx.
     - ctx_owner proof and the bth_ctx unit test, which includes a resume
       in the expiry cycle, top_ctx_expiry_resume with RESUMEs claimed near
       the expiry, and top_ctx_release_busy (pass). top_ctx_busy_pass, a
       release and a lowered timeout during a RESUME pass, passes on commit
       3418c9b (``make test-top TESTS=top_ctx_busy_pass``). The top-level
       tests cannot place a claim in the exact expiry cycle, so that cycle
       is covered by the unit test only.
   * - 5
     - A status write fails while one queue holds all 16 tags, nothing
       drains, the other queues get no tag and quiescence is denied forever.
     - high
     - A queue in error drains its jobs without status writes and has a
       stated restart, and one queue holds at most 13 tags.
     - top_status_err_full (passes)
   * - 6
     - A reset in mid soft pass closes the soft engine's clock gate, its
       control flops miss the reset edge, and a phantom completion or a hang
       follows.
     - high
     - Every clock gate is forced open during reset, the Q-Channel leaves
       reset in its run state, and the minimum reset length is 8 cycles.
     - top_reset_traffic and top_reset_soft_pass (pass). ``make gl-reset``
       and ``make gl-smoke`` (top_smoke, top_reset_first_access,
       top_reset_traffic, top_qchannel_reset) passed on the netlist of
       ``make synth`` taken from the RTL at commit 3fea2d0 (538,030 cells),
       as they did on the netlists of commits be25f07 and 14950e0.
   * - 7
     - With one cached set of column multipliers, a resume after another
       profile's pass re-derives them (255 cycles or more) and breaks the
       300-cycle figure, and interleaved profiles push first passes to about
       1,170 cycles.
     - high
     - The value scale of each position is a closed form (a power of alpha
       from the position and the code), computed as the position is used with
       nothing cached, and the body rows run two steps per cycle.
     - perf_soft with five profiles interleaved (passes). perf_resume
       (passes) follows a pass of the same profile only. A RESUME takes its
       starting values from its context and forms no multiplier, so the
       profile of the pass before it does not enter its latency.
   * - 8
     - The tail row's 17 checkpoints can carry 408 erasure and error values in
       about 64 cycles, and storing them through 64-bit macros breaks the
       latency budget.
     - high
     - bth_sel scores erased positions by products as the values pass and
       queues only head roots. The architecture first replayed the tail
       script for the winner at the end. The unit as built keeps one
       numerator and one denominator per tail lane of each candidate in a
       table of four 128-bit rows, written at four cycles a checkpoint,
       which avoids a second 32-lane step array (see the later change below
       and the Bethel-RS Architecture, section Selection).
     - perf_soft with the 32 least reliable symbols in error (passes)
   * - 9
     - RS(255,224) with 16 errors, one at the least reliable symbol, is missed
       by every even erasure count although s = 1 corrects it.
     - medium
     - Attempts use an even number of key equations, so odd d-1 gives odd
       erasure counts.
     - the algorithm model test in ``dv/algo``, the bth_gmd unit test and
       top_soft_odd_check (pass)
   * - 10
     - A parked context's profile is rewritten before its resume, which then
       runs with the new n, d and mask, and a multiplier cache keyed by
       profile index serves a stale set.
     - medium
     - A context stores its job's profile copy and the resume uses it, a
       resume mask must name positions still held back, and nothing is
       cached by profile index.
     - top_profile_rewrite between two queued soft jobs and
       top_ctx_profile_rewrite between a decode and its resume (pass)
   * - 11
     - A resume needs 6 reads and 6 writes per body row on single-port state
       banks, about 336 cycles when done one after another.
     - medium
     - The body state bank is 768 bits wide, one register set of one row
       per access, so a row loads in two accesses and stores in two. The
       shadow register set overlaps them with the steps, and a RESUME loads
       its first row while the tail row runs.
     - the gmd unit test, whose 8 body rows end 49 cycles after the tail
       row in ``make test-gmd``, and perf_resume (pass)
   * - 12
     - Two adjacent words fail hard, the second waits about 800 cycles for the
       engine, and its latency reaches 1,779 cycles.
     - medium
     - The latency figures hold with the soft engine idle at the hard
       decision, the specification states the queued bound, and the soft
       queue serves queues by priority.
     - perf_soft, both cases reported (passes)
   * - 13
     - With policy soft always on error-free traffic the step script is
       empty, so the all-soft reference is cheap and the 20% toggle ratio
       fails by construction.
     - medium
     - The reference is the same stream at the use-case-1 channel point with
       policy soft always, and soft always on error-free traffic is reported
       beside it.
     - ``make perf-toggle`` with both references, run at seed 1 by the test
       stage of CI (passes)
   * - 14
     - For n = 256 the general position rule maps position 0 and the
       extension symbol both to x^0.
     - low
     - The rule uses n' = min(n, 255) and position 255 is defined on its
       own.
     - top_n256 (passes)

A second review of the corrected architecture found three more cases in the
hard path, and the reference model found a fourth in the soft path.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A
     - With d-1 symbols erased by the threshold, erasure decoding always
       finds a codeword, so the hard path would accept any word and write
       wrong data as corrected.
     - high
     - A word with s = d-1 and a nonzero syndrome is a hard failure, and the
       soft attempts decide it.
     - top_hard_d1_error and top_hard_d1_error_soft (pass)
   * - B
     - With syndromes (x, 0, ..., 0) Berlekamp-Massey returns a locator of
       degree 0 with register length 1, so a check of root count against
       degree alone passes a word that is not a codeword.
     - high
     - The root count, the locator degree and the register length L must all
       agree.
     - top_hard_bm_length and the bth_hdd unit test (pass)
   * - C
     - An erased symbol that was already right has a Forney value of zero,
       which a nonzero-value check would turn into a false failure.
     - medium
     - A zero value fails only at a non-erased position, and a word whose
       syndromes are all zero takes the early exit as OK even with threshold
       erasures.
     - top_hard_erased_right and top_hard_zero_syndrome_erased (pass)
   * - D
     - An attempt that erases many symbols finds a codeword for most random
       words (the interface specification, section Attempts, gives the
       share), so accepting every attempt with 2e+s <= d-1 writes too many
       errors out as corrected, even with the acceptance limit at its reset
       value.
     - high
     - The acceptance limit applies to every soft candidate, not only to the
       d-1 attempt.
     - top_soft_accept_limit and top_soft_too_many (pass). In ``make
       test-models``, test_random_words_against_reedsolo in
       ``dv/algo/test_gmd_algo.py`` compares the decision of each of 600
       random words with one built from reedsolo's attempts under the rule,
       with ``ACCEPT`` at 15d for about 70% of the words and at 0x1FFF or a
       random limit for the rest, and passes with 600 decisions checked.

Later changes to the architecture were reviewed the same way, against the
specification and the algorithm model, and found these cases.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E
     - A RESUME that checks only its new attempts and scores the d-1 attempt
       again misses the result of a fresh decode. RS(40,33) with one check
       symbol held back and three head errors parks when ``ACCEPT`` equals
       the transmitted codeword's GD, and the resumed symbol at reliability
       10 brings attempt 6 under the limit.
     - high
     - Every old attempt that had a candidate is scored again. A new symbol
       agrees with the candidate exactly when its discrepancy at the
       attempt's checkpoint is zero, and a context keeps a valid bit and the
       distance of every attempt.
     - the algorithm model's resume tests in ``dv/algo``, top_resume and
       top_resume_old_winner (pass)
   * - F
     - bth_sel keeps each candidate's tail values in a table instead of
       replaying the script, and holds each tail checkpoint for four cycles.
       bth_gmd starts its body rows when the tail row is done, so the first
       body beat can be offered while the last tail checkpoint still waits,
       and a body beat taken first mixes that candidate's score.
     - high
     - bth_sel takes body beats only after the last tail checkpoint. An
       assertion in bth_sel checks the beat order.
     - The assertions a_tail_order and a_body_after_tail of bth_sel_score
       (``u_score`` in bth_sel) fail on a tail checkpoint taken after a
       body beat and on a body beat ahead of its candidate's tail
       checkpoint. They run in the sel unit test and in every top-level
       test with soft passes, among them top_hard_d1_error_soft,
       top_soft_accept_limit, top_soft_odd_check, top_soft_random,
       top_soft_d1_clean, top_soft_correct, top_soft_too_many,
       top_soft_accept_mid, top_soft_policies, top_soft_ties,
       top_soft_n256, top_soft_zero_disc, top_soft_tail_wrong,
       top_soft_attempts and perf_soft (pass)
   * - G
     - With ``ACCEPT`` at 0x1FFF the decision takes the lowest GD, and an
       attempt that erases many symbols can find a wrong codeword of lower
       GD than the transmitted one. The specification claimed that every
       pattern with 2e+s < d at some attempt is corrected, which the
       decision does not give.
     - medium
     - The specification states that such an attempt's candidate is the
       transmitted codeword and that the decision takes another candidate
       when its GD is lower. The tests check the attempt's candidate against
       reedsolo and the decision against the model.
     - top_soft_correct and top_soft_tail_wrong (pass). The reference model
       test of the claim,
       test_accept_always_corrects_every_pattern_that_one_attempt_corrects
       in ``dv/model/test_soft.py``, is marked as an expected failure and
       fails as expected in ``make test-models``.
   * - H
     - A RESUME that runs a full soft pass with its context's profile copy
       unchanged counts the positions that earlier RESUMEs filled as held
       back, so its attempts stop too early and its distances count those
       positions as 15.
     - high
     - bth_cmdq gives a RESUME the context's profile copy with the positions
       still held back in place of the puncture mask, and the whole soft
       engine works from that mask.
     - top_resume, with two RESUMEs of one word (pass)
   * - I
     - Words of jobs that may park keep context slots, so more than eight
       words can wait for the soft engine, and the soft queue of eight
       entries fills.
     - medium
     - The queue refused the next word and bth_hdd's output stage waited.
       Since finding 16 the queue holds one entry for every word store slot
       and never refuses a word.
     - top_ctx_claims and top_ctx_all_parked (pass)
   * - J
     - A RESUME decided by a full pass over the combined word takes about as
       long as a first soft decision, far above the 300-cycle target for 8
       more check symbols.
     - high
     - A RESUME continues its context's last pass. bth_newt takes the saved
       starting values and adds the new symbols, bth_gmd runs the tail row
       again and only the extra steps on the body rows loaded from its bank,
       and bth_sel scores the old candidates from saved head parts. bth_sel
       also writes a word-store row a beat, so the first 16-beat burst is
       ready about 20 cycles after the decision instead of 124.
     - perf_resume (passes, at most 265 cycles against 300 in ``make
       perf-resume``)
   * - K
     - The body rows keep only their values after the whole script, so an
       old attempt with head roots that wins after a RESUME has lost its
       head roots and their values.
     - high
     - bth_sel keeps the head-root queue in one region per context and a
       summary of every candidate's head part, so the winner's head roots
       are read from its context's region and never recomputed.
     - top_resume_old_winner and the chain set of the sel unit test (pass)
   * - L
     - A RESUME whose new symbols leave the last attempt where it was has
       no new checkpoint, and a body row that waits for its last checkpoint
       never ends.
     - medium
     - bth_gmd runs no body row when a RESUME adds no checkpoint, and the
       pass ends after the tail row.
     - top_resume_no_new_attempt and the gmd unit test (pass)

A review of the incremental-redundancy design as built, against the
specification, found these cases.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - A RESUME skips the hard decision. Take RS(255,223) with policy 1,
       ``ACCEPT`` at its reset value (495) and check symbols 24 to 31 held
       back. A DECODE with PARK of 247 symbols, all at reliability 12, with
       13 symbol errors fails hard (2*13 + 8 > 32) and soft (every GD at
       least 861) and parks. The RESUME brings the 8 check symbols, correct.
       A fresh DECODE of the combined word is corrected on the hard path,
       but the RESUME scores the right candidate at about 1,077, completes
       FAILED and frees the context, so the word is lost.
     - high
     - A RESUME with policy 0 or 1 gets the hard decision of the combined
       word beside its soft pass. bth_hdd_resume finds the erasures from
       the context slot and the positions still held back, bth_hdd decodes
       the record as a DECODE with PARK and posts a verdict for the tag, and
       bth_sel drops the pass when the hard path has completed the job.
     - top_resume_hard_first and top_resume_policies (pass, earlier listed
       in ``dv/known_failing.txt`` because the block then completed those
       RESUMEs from the soft path), perf_resume (passes), the bth_hdd unit
       test (RESUME records beside a DECODE stream, passes) and the bth_sel
       unit test (verdicts before and after the end beat, ok, failed and
       aborted, passes)
   * - 16
     - The soft engine is in a pass and the soft queue holds words of queues
       0 to 2. Queue 3 issues RESUMEs R1 and R2 of two contexts.
       bth_ctx_resume holds R1 until bth_newt takes it, so R2's beats are
       not taken, and queue 0's jobs behind R2 on the input stream wait for
       every queued pass although stream slots are free.
     - medium
     - A RESUME's beats go down the decode stream. bth_syn writes the new
       symbols into the context's slot at input rate, with a bit write mask
       for the partial rows, and offers the request to the soft queue, which
       holds one entry for every word store slot and never refuses a word.
       bth_ctx_resume takes the request from the queue, reads the new
       symbols back from the slot, and sends the hard decision request of a
       policy 0 or 1 RESUME before its pass.
     - top_resume_no_stall (passes, earlier listed in
       ``dv/known_failing.txt`` because the first queue 0 word then waited
       for a RESUME's soft pass), perf_resume (passes), and the syn, sort,
       ctx and ctxres unit tests
       (pass)
   * - 17
     - The FAILED_PARKED record is in memory before its write response
       returns, and the context parks only at that response. A RESUME
       posted as soon as the record is read can meet the context still busy
       and complete CTX_NOT_FREE, and a driver that takes that as final
       loses the word at expiry. A DECODE with ``PARK`` that reuses a
       context after a success record meets the same race.
     - medium
     - bth_ctx holds a claim on a busy context whose owner's status write
       has started until that write is answered, and then decides it on the
       parked or free state. A claim that arrives before the write starts
       still completes CTX_NOT_FREE at once. Finding 20 later confined the
       wait to the claim's own queue.
     - top_park_race (passes, earlier listed in ``dv/known_failing.txt``
       because each claim then completed CTX_NOT_FREE), the held claims of
       the ctx unit test, one behind a 200-cycle write response, and the
       ctx_owner proof (pass). A release, a 3-cycle timeout, a failed
       status write and an abort meeting a held claim are run by
       top_held_claim_release, top_ctx_status_err and top_abort_held_claim
       (pass)
   * - 18
     - A DECODE with ``PARK`` holds back all d-1 check symbols and RESUMEs
       bring them a few at a time. A RESUME that adds no attempt runs no
       body row, so the saved script length and the body bank must stay in
       step across it, and no test parked with every check symbol held back
       or chained RESUMEs of odd sizes.
     - medium
     - No fault was found. The chain is tested as the review asked, and the
       assertion that the script length holds when no body row runs stays.
     - top_resume_chain_full (passes). It runs RS(255,223) with all 32
       check symbols held back, RESUMEs of 1, 1, 3 and 27 symbols under
       policies 1 and 2, and a chain that leaves one position held back,
       each against the model.

A review of the release RTL, read as a chip team would before tape-out,
found these cases. Each changed the architecture of one unit.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - The soft queue keeps 24 entries of job header, slot and syndromes
       (about 430 bits each) in flops, read through a 24-way multiplexer
       and written by two ports: 10,372 flops and 64,917 cells in
       ``make synth TOP=bth_sort_queue``. bth_hdd carries the header and
       syndromes through its three stages only to hand them to the queue.
     - medium
     - bth_hdd writes the header and syndromes of a word that may go to the
       soft path into a two-port payload RAM of the queue, indexed by the
       word store slot, as it takes the syndrome record, and carries only
       the slot through its stages. The queue chooses on per-slot valid and
       queue bits and pairwise arrival order, and reads the winner from the
       RAM into its offer register. A RESUME's header goes to a bypass
       register when it wins in the cycle it is written. 5,062 cells,
       861 flops and 12 macros in ``make synth TOP=bth_sort_queue``.
     - the sort and hdd unit tests with the payload RAM, perf_soft,
       perf_resume, top_resume_no_stall, every soft and RESUME top-level
       test and ``make perf-toggle`` (pass). ``make perf-toggle`` also
       passes at seeds 2 and 3 on commit 3418c9b (test plan, section
       Performance).
   * - 20
     - RESUME R of queue 3 is rung as soon as the FAILED_PARKED record of
       its context is in memory, and the status write gets a 400-cycle
       response. The held claim stops the accept stage, so queue 0's
       DECODE jobs wait for that response, 758 to 885 cycles from doorbell
       to status record against 464 to 591 without the held claim, and
       the faults use case requires that no other queue is disturbed.
     - medium
     - bth_cmdq keeps a copy of the context table's hold (bth_cmdq_hold)
       and sets a claim on a held context aside in a register of its
       queue. That queue takes no further descriptor until the claim is
       offered again at the owner's tag free. The other queues are checked,
       claimed and issued meanwhile.
     - In top_held_claim_latency (passes) a queue 0 DECODE posted while a
       queue 3 RESUME is held takes 466, 601 and 600 cycles from doorbell
       to status write, within the bound of 691 cycles that
       top_held_claim_baseline sets (``make test-top
       TESTS=top_held_claim_latency``). The held_claim case of the cmdq unit
       test (passes) runs 8 queue 0 DECODEs and a queue 2 claim while a
       queue 3 RESUME waits on a 400-cycle write response, and checks that
       the RESUME is offered in the cycle after its owner's tag free. The
       cmdq_order proof with a claim set aside and the ctx_owner proof,
       which shows that the copy in bth_cmdq equals the hold of
       bth_ctx_table, pass.
   * - 21
     - In bth_ctx_resume the abort tags reach ``o_sort_ready`` through
       logic with no register between (+5.95 ns of that path in
       ``make synth TOP=bth_ctx_resume``), so at the top level the path
       adds to whatever drives the abort tags.
     - low
     - ``o_aborted`` comes from the abort register alone, which samples the
       tags at the take and in every later cycle of the job. A tag that
       rises in the cycle a RESUME commits is seen one cycle later, and the
       job completes once, as ABORTED, further down the soft engine.
       ``make synth TOP=bth_ctx_resume`` fails when a path from the abort
       tags to ``o_sort_ready`` exists.
     - the abort cases of the ctxres unit test in the take and commit
       cycles, top_abort_soft_queue and top_abort_soft_engine (pass), and
       ``make synth TOP=bth_ctx_resume`` (no path)

A review of the plan for a second soft engine found these cases. The review
numbered them 19 to 23, and they follow on here as 22 to 26. The results in
the last column come from runs at seed 1 outside CI, of a build with two
engines made from the RTL and testbench of commits 1f4445f, c6d8b36 and
03ef225 taken together, unless a row names another run. They are listed in
the test plan, section Two soft engines. The clean ``.ci/run`` of commit
330b4a7 then passed every two-engine test named below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - A target of 1.8 times the one-engine rate cannot be met with two
       engines. The input stream caps them at about 257 cycles a word, and
       one engine already takes a worst-case pass about every 437 cycles,
       so the ratio is at most about 1.7.
     - missed target
     - The figure is the policy 2 stream itself. 100 back-to-back
       RS(255,223) words at the use-case-1 channel point, every word on the
       soft path, must pass at 0.95 symbols per cycle or more with two
       engines, and the one-engine rate is reported beside it.
     - ``make perf-capacity``, which runs both engine counts. On commit
       4abc1a9 two engines give 0.967, 0.967 and 0.960 symbols per cycle at
       seeds 1 to 3 against 0.606, 0.604 and 0.604 for one (test plan,
       section Performance). The two-engine run here gives 0.967 (25,500
       symbols in 26,364 cycles, passes).
   * - 23
     - Engine 1's bth_sel offers only the outcome beat of a FAILED word
       while the output arbiter serves engine 0. With a gate rule of "head
       register or a unit busy" its clock stops, the arbiter takes the
       beat, bth_sel's valid flop never sees an edge, and the beat is taken
       twice.
     - high
     - Each engine's gate keeps every enable term of the single soft gate
       and adds a beat offered to the output arbiter.
     - top_eng_failed_held, with the gates as built (passes, 4 outcome-only
       jobs handed to the output right after the other engine's data). The
       test does not show that the term is needed. It also passed with the
       output beat term taken out of the gate enable of bth_soft (one run
       on the RTL of commit 342f67a), because bth_sel's busy output stays
       high while its output FIFO holds a beat, so no test fails on the
       term alone.
   * - 24
     - With "engine 0 first", word B that fails 256 cycles after word A
       goes to engine 0 behind A while engine 1 idles, and takes about 998
       cycles.
     - missed target
     - An unpinned word goes to the engine that holds the fewest passes
       (its head register plus the passes taken and not ended) among those
       that can receive it, the lower index on a tie. The pair target
       bounds the second word at 900 cycles, and the test checks that its
       pass ran on the other engine.
     - The last pair of perf_soft at two engines (passes). The second word
       ran on engine 1 and was decided 794 cycles after its last read beat,
       the first word 798 cycles after its own, the same figures as on
       commit 4abc1a9 at seed 1 (test plan, section Performance). The rule
       itself is checked by the sort unit test at two engines and by the
       soft_queue proof.
   * - 25
     - Halving the context banks to 8 contexts per engine halves their
       depth, and no 128-row macro exists, so the block would go from 48
       to about 69 macros.
     - lesser (area)
     - Both engines together use no more macros than one engine does
       today, by half-width full-depth macros with two accesses a vector
       or by one bank set shared through a port arbiter. The resume figure
       must still hold.
     - Not in place. Each engine of the two-engine build keeps full
       16-context banks of its own. ``make synth ENGINES=2`` counts 81 SRAM
       macros against 48 at one engine (Sign-off, section Soft engines). perf_resume passes at two engines with these
       full banks, which says nothing of the smaller banks still to be
       built.
   * - 26
     - A policy 1 RESUME corrected by the hard path has its status answered
       and every queue drained while its dropped soft pass still runs. The
       interface's quiescence definition is met, so the testbench expects a
       grant, but the design denies.
     - lesser
     - Quiescence adds that no soft pass runs on any engine, and the
       Q-Channel denies until then. Each engine's pass count keeps the core
       busy until its dropped pass ends.
     - top_eng_qchannel_dropped at two engines (passes). With every record
       answered and the queue drained, the engines still held 1 and 3
       passes and the request was denied, and it was accepted once both
       were idle. It also passes at one engine (commits fdf7e82, 675bc9e,
       60e184d and 9fb37fc), where top_qchannel_dropped_pass covers the
       case in ``make test``. Since commit c6d8b36 the engine monitor also
       fails any test in which quiescence is granted while an engine holds
       a pass or a head word.
