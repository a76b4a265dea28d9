Bethel-RS Test Plan
===================

The block is verified against the Bethel-RS Interface Specification, never
against the RTL. A transaction-level reference model in Python computes every
expected status record and output buffer. It uses galois for field
arithmetic, NumPy for the channel and reedsolo as an independent decoder, and
it writes vector files that the SystemVerilog testbench reads. The testbench
drives the block through an APB4 bus-functional model and an AXI4 memory
model, compares every status record and every byte of memory with the
model's, and exits non-zero on the first mismatch. Every test prints its
progress as it runs and runs with assertions on.

Each test has a short name, which the testbench takes as its test selector.
CI runs every test once, at the default ``SEED`` of 1. A top-level scenario
is generated from ``SEED`` together with the seed in its case file, and
every Verilator simulation gets ``SEED`` as its seed, which sets the random
initial state and the testbench's random functions. The vectors of the unit
tests come from fixed seeds in their generators. A failure is therefore
repeated by running the test again with the same ``SEED``. Other seeds are
run by hand, for example ``make test-top TESTS=top_soft_random SEED=2``.


Stimulus and checks
-------------------

Channel
~~~~~~~

Soft-decision traffic comes from a BPSK channel on additive white Gaussian
noise. Each coded bit is sent as +1 or -1 with noise variance 1/(2 Es/N0),
where Es/N0 is per coded bit. The bit LLR is 2y/sigma^2 and the hard symbol
comes from the signs. The symbol reliability is min(15, floor(m)), where m is
the smallest LLR magnitude among the symbol's 8 bits. The use-case-1 channel
point is Es/N0 = 5.0 dB, and the random soft tests also run at 4.5 dB and
5.5 dB. At all three points at most 5 in 100 RS(255,223) codewords sent have a
GD under 15d, so ``ACCEPT`` = 0 corrects few words there. The reference
model's tests check this.

Memory and bus models
~~~~~~~~~~~~~~~~~~~~~

The AXI4 memory model returns read data after a latency of 0 to 64 cycles,
drops ``i_awready``, ``i_wready`` and ``i_arready`` at random, and can answer
any chosen address with SLVERR or DECERR. The APB model inserts random idle
cycles between accesses. The perf tests use a fixed 40-cycle latency with no
backpressure.

Checks in every top-level test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* An AXI protocol monitor checks the AXI rules of the interface
  specification, including burst size and length, 4 KB boundaries, strobes,
  outstanding limits and ``o_rready`` and ``o_bready`` high outside reset.
* A memory checker fails on any write outside a job's ``DST`` or status
  record, and on any data write after its job's status record.
* A scoreboard checks every status record, its order per queue, ``CONS``,
  ``IRQ_STATUS`` and ``o_irq`` against the model.
* A monitor bound to bth_gmd checks every beat of every soft pass against the
  soft engine's algorithm model: the pass header with its profile copy,
  syndromes, tail positions, tail reliabilities and reliability sum, the tail
  values at each checkpoint, and the body rows with their roots. The soft
  queue's order is not predicted, so each pass is matched to the model's list
  by its syndromes and tail positions. A pass that the model does not expect
  fails the test, and so does a required pass that never comes. A pass is
  required when its queue is neither aborted nor reset. A RESUME pass is
  predicted as a fresh pass of the algorithm model over the combined word in
  the RESUME order and is checked beat for beat in the same way, except that
  its body beats are expected only for the checkpoints that the context's
  last pass did not have. The header's count of those old checkpoints is
  checked, and any other body beat is an error. When the scenario ends, the
  monitor must hold no open pass and no beat that no pass claimed. The
  generator also holds the reference model's soft decision of every RESUME
  against that pass. A RESUME with policy 0 or 1 that the hard path
  corrects still has its pass on the link, and the pass is required.
  A self-test runs the monitor on bth_gmd alone with the passes of
  top_soft_correct, under random stalls on every channel, and one pass that
  the model does not expect. It runs by hand with
  ``dv/tb/link_selftest/run.sh`` and is not part of ``make test``.
* A watchdog fails the test when no queue makes progress for 100,000 cycles.

A scenario can also read the soft path activity, which is high while the
clock enable or the busy output of bth_sort, bth_newt, bth_gmd or bth_sel of
any soft engine is high, and the number of passes open on the bth_gmd links
of every engine. The
activity comes from the probes of the soft idle monitor, so a design without
those units fails such a step. With the soft path guard armed, the test fails
when ``o_qacceptn`` is low while the activity is high.

When two attempts of one word yield different accepted codewords, the model
reports the word separately and it does not count as a miss.


Unit tests
----------

Every unit has a testbench of its own, in the unit's folder under
``dv/unit``. The soft queue (bth_sort_queue) is tested beside bth_sort, and
bth_hdd_resume inside bth_hdd.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Make target
     - Checks
   * - ``make test-gf``
     - bth_gf_mul and bth_gf_inv on every operand pair, one pair a cycle,
       against log and antilog tables that ``gen.py`` builds with galois
   * - ``make test-enc``
     - bth_enc on ENCODE and RELEASE jobs against reedsolo, with n = 256
       extended by the word's value at the last root. Directed profiles
       at the code limits, puncture and RELEASE masks of one and of every
       check symbol, runs that keep the generator's key while n and the
       masks change, and 600 random jobs with output stalls, input gaps,
       read errors, aborts and resets in mid job. The generator cache hit
       is checked on jobs without stalls, errors, aborts or resets.
   * - ``make test-qch``
     - bth_regs_qch with the core clock gated as in bth_top. Accept when
       idle, deny with work until the request is withdrawn, wake on
       ``o_qactive``, APB reads and held writes while stopped, a write in
       the accept cycle, reset while stopped and while denied, a request in
       the first cycle after reset, and 300 random rounds. Every request
       must be answered within 3 to 8 cycles, and the core must see no
       clock edge while stopped.
   * - ``make test-regs``
     - bth_regs against a model of the register table. Every register's
       reset value, read and write, every ``o_pslverr`` cause, profile
       checks, ``IRQ_STATUS`` and its masks with set over clear, queue
       control, contexts, the Q-Channel, reset in each APB phase and random
       traffic, then reset under random state. ``CONFIG`` must read the
       engine count of the build with every other bit 0, whatever is written
       to it. Every constant, offset and field of ``sw/include/bth_regs.h``
       is compared with the package.
   * - ``make test-cmdq``
     - bth_cmdq with a stub bth_dma and bth_ctx. Fetch order, priority,
       prefetch depth, tag limits, completions in random order, status order
       per queue, abort, descriptor read errors, status write errors with
       drain and restart, records already sent when an error returns. A
       model of the context table's hold follows the grants, status write
       starts and tag frees, and every test fails when a claim is offered on
       a context that the model holds. In the held_claim case a queue 3
       RESUME waits on a 400-cycle status write response of its context's
       owner while 8 queue 0 DECODEs and a queue 2 claim of another context
       are issued. The RESUME must be offered in the cycle after the owner's
       tag free, and the ENCODE behind it on queue 3 must wait for it.
   * - ``make test-dma``
     - bth_dma with the AXI memory model. DECODE and RESUME input on the
       decode stream. Unaligned buffers, 4 KB splits,
       8 reads outstanding, ``o_rready`` high with a stalled datapath, write
       completion after the last response, error folding. The soft engine's
       port sends beats of one to eight symbols, with every count, beats
       that cross an AXI beat and a 4 KB page, aborts in mid job and jobs
       with only an outcome, and 8-symbol beats must be taken at one a cycle
       (at most 1.05 cycles a beat over 100 RS(255,223) words).
   * - ``make test-hdd``
     - bth_syn and bth_hdd from model vectors. Random errors and erasures
       inside and outside the radius, the three cases of the second review,
       n = 256 with the extension in error. RESUME records on the second
       input, beside a stream of DECODE words on the other tags, with the
       context slot holding the combined word and stale values at the
       positions still held back. A RESUME must give the outcome and data
       of a fresh DECODE with ``PARK`` when the hard decision succeeds, and
       no beat but a failed verdict when it fails. The verdicts must come in
       the order of the records, and the record's fields (erasure count,
       extension flag, erasure locator) are checked against those bth_syn
       forms. The cases include every check symbol still held back, zero syndromes
       with erasures, too many erasures, the extension held back, erased or
       wrong, and aborts. The RESUME records come from two engines, each
       request held until it is taken. bth_hdd must take one request a
       cycle, pass no waiting engine twice for another, and give each
       engine the verdicts of its own requests in its own queue, in the
       order they were taken. Data beats carry one word-store row each. The
       testbench models the soft queue's payload RAM and keeps its write
       port busy at random. It fails when an error-free word writes its
       payload, when a payload is written with the port busy, and when a
       word is handed to the soft queue by a slot that holds no payload or
       another slot's, and it requires records held off by a busy port.
   * - ``make test-syn``
     - bth_syn's word store writes and RESUME requests. DECODE and RESUME
       jobs of random codes and masks, every write's slot, position, flags
       and row end against the job, the RESUME request only after its last
       write, the read error flag of every context, and at full rate no
       RESUME beat may wait.
   * - ``make test-sort``
     - bth_sort's tail order against the model, and beside it the soft
       queue (bth_sort_queue), once with one engine and once with two, each
       with 4,000 words. Words of the hard path and RESUME requests arrive
       on both inputs, in the same cycle as well, and the engines take them
       at random with pass counts that rise and fall. A reference of the
       rules (pinning, priority and age, the fewest passes among the engines
       that can receive a word with ties to the lower index, one move a
       cycle, give-way, stranding, a take before either) predicts
       every engine's head register in every cycle, offered from the second
       cycle after its move. A RESUME must be offered only to
       bth_ctx_resume, no word may be refused, and every word must be taken
       once, by an engine that may run it. The payload of a hard-path word
       is written as bth_hdd would take its record, and the slot arrives
       some cycles later, or never when the hard decision succeeds. No
       payload is written in a cycle a RESUME arrives, and the port's free
       flag must be low then. Every offered header and syndrome set must
       equal the one written. Each run must include RESUMEs, both inputs in
       one cycle, every slot waiting, payloads never queued and held off by
       a RESUME, a give-way of a word and of a RESUME, and a move in the
       cycle of a take. The run with two engines must also include a
       stranded word, a tie, a tie won by engine 1 because engine 0 could
       not receive the word, a move into an engine above the fewest passes,
       takes by both engines in one cycle and words without a context on
       each engine.
   * - ``make test-newt``
     - bth_newt starting values against the model's erasure decoder. Chains
       of a DECODE with ``PARK`` and its RESUMEs, with other passes between,
       expect the starting values of a fresh pass in the RESUME order from
       the context's bank, including the extension symbol held back and
       arriving, d-1 = 2 and 32, one and all symbols arriving, and a context
       reused after its RESUME. A RESUME with d-1 = 32 (16 at the reduced
       size) and 8 arrivals must take at most 16 cycles, and the set must
       hold at least one.
   * - ``make test-ctxres``
     - bth_ctx_resume against a model built on galois: the merged
       syndromes, the RESUME tail order, the source lane and new symbol of
       every lane, read errors and aborts. The new symbols are read from a
       word store model whose other positions hold junk, the read error
       comes by context with every other context's flag inverted, and a
       policy 0 or 1 RESUME must send exactly one hard decision request, with
       the merged syndromes and the held positions, no later than its pass.
       Besides the aborts at the header, after the data and after the hard
       request, an abort is raised in the cycle the request is taken and in
       the cycle the job commits to its pass, by its hard request or by the
       pass itself. An abort at the take must complete the job ABORTED from
       bth_ctx_resume. One at the commit must let the pass leave, with its
       hard request, and no outcome beat, and both kinds of commit must be
       hit. ``make synth TOP=bth_ctx_resume`` fails when the abort tags have
       a path to ``o_sort_ready``.
   * - ``make test-gmd``
     - bth_gmd candidate values at every checkpoint against the model for
       random tails and long runs of zero discrepancy. Chains of a DECODE
       with ``PARK`` and its RESUMEs, with passes of other contexts and
       without a context in between, expect the tail beats of a fresh pass
       in the RESUME order and body beats only for the new checkpoints,
       including RESUMEs with no extra step, with no new attempt and with
       40 extra steps. The body rows of an RS(255,223) RESUME with 8 extra
       steps must end within 60 cycles of the tail row.
   * - ``make test-sel``
     - bth_sel decisions, corrected data and outcome fields against the
       model, whose attempts are checked against reedsolo for n up to 255.
       RS(255,223) worst cases, random codes with odd and even d-1,
       punctured profiles, n = 256 with the extension symbol wrong, erased
       or held back, reliability ties, error-free words, d-1 erasures, too
       many errors, the three kinds of ``ACCEPT`` and words that only the
       d-1 attempt decodes. Spoiled lane values make the first choices
       fail the syndrome check, so the unit must fall back to the next
       accepted candidate or fail. Random input gaps, word store latency and
       output backpressure, the starting row replaced by garbage once the
       end beat is taken, the slot freed once after its last read, aborts
       at the header, in the input and in the write-out, aborted end beats
       and reset in mid pass. Chains of a pass that holds a context and its
       RESUMEs, with body beats only for the new checkpoints, include old
       candidates with head roots that win after a RESUME. Every RESUME
       pass with policy 1 waits for a hard verdict, posted before its header
       or up to 600 cycles after its end beat. An ok verdict must drop the
       pass with no data, outcome or free, a failed one must let it complete
       as before, and no beat may leave before the verdict, also for
       aborted passes. Every data beat's count must end at a word-store row
       boundary. For RS(255,223) the
       cycles from the end beat must stay within 80 to the first output
       beat and within 110 to the last data beat.
   * - ``make test-ctx``
     - bth_ctx claims, compare-and-set, expiry and release in random cycles
       against a scoreboard of owners, and word store rows against a model,
       including the partial rows of a RESUME over a context word. Directed
       claims are held with ``o_claim_ready`` low behind an owner's status
       write, one for 200 cycles, and then decided. bth_cmdq never offers
       such a claim, so this hold is run only here. The store has eight
       readers, and the first two are served first as in bth_top. A
       priority reader may wait only for a row write, for a row of its own
       slot still being collected or for a priority reader of lower index.
       Any reader may wait at most 10 cycles that no priority reader and no
       row write takes.


Top-level tests
---------------

Normal operation
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checks
   * - top_smoke
     - ``ID`` and ``VERSION``, one ENCODE and one DECODE on queue 0
   * - top_regs_access
     - Every register's reset value, access and fields, every ``o_pslverr``
       cause, ``i_pstrb`` on every register, reserved bits, ``PSTATUS`` for
       every failing check
   * - top_encode
     - ENCODE against reedsolo for random profiles, first roots and
       puncture masks, n = 16 to 255
   * - top_release
     - RELEASE of random subsets of the held-back symbols
   * - top_hard_random
     - DECODE with random errors and held-back positions inside and outside
       the radius, policy 0, results against the model
   * - top_hard_threshold
     - Threshold erasures at every ``ERASE_THRESH`` value
   * - top_short_codes
     - Back-to-back DECODE of 25 short codes, 200 words each, against the
       short-code rate rule (see Performance, Short codes). Known failing on
       missed throughput targets only (scope ``rate`` in
       ``dv/known_failing.txt``)
   * - top_priority_tags
     - Strict priority across four queues, 13 tags on one queue with the
       others still served, then all 16 tags in use while write responses
       take 1,500 cycles and soft passes hold queue 1
   * - top_soft_order_queues
     - A soft word of queue 2 under policy 1, then of queue 1 under policy 2,
       followed on its queue by hard RS(64,56) words and an ENCODE, while a
       higher-priority queue posts three short jobs once the soft word's
       input is read. The later words of the soft word's queue must write
       their ``DST`` before it, the other queue's last record must come
       before its record, and the records of each queue stay in descriptor
       order.
   * - top_soft_random
     - DECODE at the three channel points with policies 1 and 2 against the
       model
   * - top_soft_correct
     - Patterns with 2e+s < d at one attempt, with ``ACCEPT`` = 0x1FFF, on
       RS(255,223), RS(128,112), RS(255,224), a punctured RS(64,48) and
       n = 256, including the 20 errors of finding 1 that only the d-1
       attempt corrects. The model checks that the named attempt returns the
       word sent, and the decision is compared with the model.
   * - top_soft_too_many
     - Too many errors with ``ACCEPT`` at its reset value, flagged FAILED with
       nothing written
   * - top_soft_accept_mid
     - DECODE at the use-case-1 channel point with ``ACCEPT`` = 3000
   * - top_soft_policies
     - Policies 1 and 2 beside policy 0 and hard-corrected words, with soft
       passes for exactly the words the policies send there
   * - top_soft_attempts
     - Every attempt of every soft pass against reedsolo's
       errors-and-erasures decoder with the same least reliable positions
       erased: the same codeword or none, the same error positions and
       values, and the same values at the erased positions. The words are
       channel words at 4.5 and 5.0 dB, constructed tails and reliability
       ties on RS(255,223), RS(255,224), RS(128,112), RS(40,32), a
       punctured RS(64,48) and b = 112, and a RESUME in its own order. The
       generator checks the model's passes and refuses to write the
       scenario on a mismatch or with fewer than 30 passes, and the link
       monitor holds the block's values at every checkpoint to the same
       passes. n = 256 is left out, because reedsolo has no extended code.
       The algorithm model's own test covers it against an extension built
       on reedsolo.
   * - top_soft_channel
     - 76 channel words under policy 2. RS(255,223) at 4.7 and 4.9 dB and
       RS(255,239) at 5.5 and 5.7 dB give 16 words each with ``ACCEPT`` =
       0x1FFF, and 4.8 and 5.6 dB give 6 words each with ``ACCEPT`` at its
       reset value. Every attempt is held against reedsolo, and every status
       record and ``DST`` byte against the model. The generator counts the
       words for which some attempt returns the word sent, and how many of
       them the decision returns. At seed 1 that is 44 of 55, with 22 of 23
       and 22 of 25 under 0x1FFF and none of 7 under the reset value
       (``make test-top TESTS=top_soft_channel``). The words that the
       decision misses have another candidate at a lower generalized
       distance, or lie above the reset limit of 15d.
   * - top_resume
     - DECODE with ``PARK`` then RESUME, result against a fresh decode of
       the combined word in the same order, parking again on a second
       failure
   * - top_ctx_claims
     - CTX_NOT_FREE, ``CTX_RELEASE``, timeout and ``CTX_EXPIRED``,
       ``CTX_STATE`` and ``CTX_OWNER``
   * - top_resume_batches
     - Words parked under eight profiles (RS(255,223) with 8 and 16 held
       back, n = 256 with the extension held back alone and with others,
       RS(32,24) and RS(48,37), every other and the first four check symbols
       held back), with ``ACCEPT`` = 0 and values above 15d. Each word is
       resumed in batches of 1, 2, 8 or all the symbols still held back,
       round after round, until it decodes or holds nothing back. Every
       status record and ``DST`` byte is compared with the model.
   * - top_resume_old_winner
     - RS(40,33) with one check symbol held back and three head errors,
       parked under an ``ACCEPT`` at the transmitted codeword's distance. The
       RESUME is decided by an attempt that the parked pass already had and
       that has a head root. The generator finds the word with the algorithm
       model and refuses to write the scenario if the case is not hit.
   * - top_resume_no_new_attempt
     - RS(255,223) with 8 held back, resumed with one symbol, which leaves
       the last attempt unchanged, then with the other seven
   * - top_resume_chain
     - One word resumed four times, two symbols at a time, while another
       queue parks, resumes and decodes words of other contexts and words
       without a context
   * - top_resume_reuse
     - Contexts resumed to a decision, claimed again by a DECODE with
       ``PARK`` of another code, and resumed twice more
   * - top_resume_hard_first
     - RS(255,223) with policy 1, ``ACCEPT`` = 0 and check symbols 24 to 31
       held back. A DECODE with ``PARK`` of 247 symbols at reliability 12
       with 13 errors fails hard and soft and parks. The RESUME brings the 8
       check symbols right and must complete CORRECTED from the hard path,
       with the data written and the context free. The generator checks
       from the model that the DECODE fails hard, that every candidate of
       its soft pass has a GD of at least 861, that the combined word is
       hard-correctable and that no candidate of the RESUME's soft pass is
       under the limit, and refuses to write the scenario otherwise. The
       word is parked and resumed twice in the same context.
   * - top_resume_policies
     - Words parked under policies 0, 1 and 2 (RS(255,223) with 8 and 16
       held back, n = 256, RS(48,37), RS(64,48) and RS(40,32)), with
       threshold erasures among the first symbols, resumed round after
       round in random batches of 1 to 8 symbols, some of them under the
       threshold or wrong. Three more words under policy 1 carry right
       symbols under ``ERASE_THRESH`` = 15, so that only the soft path can
       correct them. Every status record and ``DST`` byte is compared with
       the model's fresh DECODE with ``PARK`` of the combined word. The
       generator prints the mix and refuses one with fewer than 3 hard
       successes, 3 soft successes, 2 FAILED and 5 FAILED_PARKED.
   * - top_resume_chain_full
     - RS(255,223) with all 32 check symbols held back, resumed with 1, 1, 3
       and 27 symbols under policy 2 and under policy 1. The policy 1 word
       has 5 symbols under the threshold, so its hard decision cannot
       succeed before the last RESUME. Three more words are resumed with 31
       symbols, so that one check symbol stays held back, and one of them,
       which parks again, with the last symbol.
   * - top_ctx_all_parked
     - All 16 contexts parked from queues 1 and 2 while hard and soft DECODE
       traffic runs on queues 0 and 3, claims and RESUMEs that must fail,
       then RESUMEs and releases, with ``CTX_STATE`` and ``CTX_OWNER`` read
       after each step
   * - top_ctx_profile_rewrite
     - The profile of parked words rewritten in every field (n, ``CHECK``,
       ``FIRST_ROOT``, ``PUNCT``, ``ACCEPT``, the policy) before their
       RESUMEs, which must decode with the stored copy. The copy has policy
       2 and the last rewrite policy 1, so a RESUME that took the register's
       policy would be decided by the hard path. A RESUME mask that only the new
       ``PUNCT`` holds back gives ``MAL_RESUME_MASK``.
   * - top_qchannel
     - Accept when quiescent, deny with work, wake on a ``PROD`` write while
       stopped, timers held while stopped
   * - top_qchannel_deny
     - Deny with descriptors posted and ``o_arvalid`` held off, with a job
       in flight and ``o_awvalid`` held off, with reads and with writes
       outstanding, ``o_qactive`` high in each, accept once drained
   * - top_qchannel_error_queue
     - A queue left in ERROR with ``ENABLE`` set and drained, once with
       descriptors never fetched behind the failed record (12 ENCODE jobs,
       the second status write failing) and once with none (one job). After
       3,000 idle cycles ``o_qactive`` must be low and a request accepted.
       The queue is then restarted at the failed record, and in the second
       case with ``CONS`` written past it, and the jobs posted again must
       complete.
   * - top_qchannel_wake
     - ``o_qactive`` high and ``o_pready`` low for a ``QCTRL``, ``CONS`` or
       ``CTX_RELEASE`` write while stopped, completion once ``i_qreqn``
       rises, then traffic on the woken queue
   * - top_qchannel_parked
     - Accept with contexts parked, the context timer held while the core
       clock is stopped past ``CTX_TIMEOUT``, expiry after the wake plus the
       remaining count, a RESUME after the wake
   * - top_qchannel_reset
     - ``i_qreqn`` raised with reset applied at once while stopped and while
       denied, run state after reset, then a new accept and traffic
   * - top_qchannel_dropped_pass
     - Three RESUMEs of RS(255,223) under policy 1 that bring all 32 check
       symbols and that the hard path corrects. Once every record is
       answered and the queue reads drained, the last dropped pass must
       still be running, and a request must then be denied. A request after
       the soft engine has gone idle must be accepted. The soft path guard
       is armed throughout.
   * - top_random_mix
     - Random operations on four queues with backpressure, error responses,
       aborts and profile writes

Errors, races and reset
~~~~~~~~~~~~~~~~~~~~~~~

The last column names the findings of the design review that the test covers.

.. list-table::
   :header-rows: 1
   :widths: 28 60 12

   * - Test
     - Checks
     - Finding
   * - top_malformed
     - Every malformed reason and their precedence
     -
   * - top_desc_read_err
     - Error on a descriptor read, queue goes on
     -
   * - top_data_read_err
     - Error on ``SRC`` and on ``REL`` reads, nothing written
     -
   * - top_data_write_err_last
     - SLVERR on the last data burst of a hard-corrected word, one status
       record after it
     - 2
   * - top_status_err_full
     - SLVERR on a status write with the job table full, traffic on another
       queue, drain count, records sent behind the failed one, restart
     - 5
   * - top_abort_fetched
     - Abort with descriptors fetched and not issued
     -
   * - top_abort_hdd
     - Abort while a job is in bth_hdd
     - 3
   * - top_abort_soft_queue
     - Abort while jobs wait for the soft engine, ABORTED records, another
       queue undisturbed
     - 3, 21
   * - top_abort_soft_engine
     - Abort in mid soft pass, another queue undisturbed
     - 3, 21
   * - top_abort_soft_behind
     - Abort of queue 2 100 cycles after its word's pass opens on the
       bth_gmd link, with a policy 2 word of queue 3 read in behind it. The
       aborted word must complete ABORTED, the queue 3 word must take the
       engine next and decode as the model says, and a burst of 18 jobs on
       both queues, soft and hard, must then complete.
     - 3
   * - top_abort_sel_next
     - Twenty rounds, each an abort of queue 0 timed from the offer of its
       word's end beat on the bth_gmd link (0 to 60 cycles later), while
       bth_sel still works on that word and a policy 2 word of queue 1 is
       next on the same engine. At two engines rounds 13 to 20 first put a
       long queue 2 word on engine 1 so that both words share engine 0. The
       aborted word completes ABORTED or with its own result, the queue 1
       word must decode as the model says, and queue 0 runs again after its
       restart. The scenario step ``link_wait_offer`` counts offered end
       beats.
     - 3
   * - top_ctx_abort
     - Abort with contexts parked, which stay parked and resume after the
       restart, and abort 200 cycles after a RESUME is posted, while it is
       in the soft engine, which must complete ABORTED and free its context
     - 3
   * - top_ctx_release_busy
     - ``CTX_RELEASE`` while a RESUME or a DECODE with ``PARK`` holds the
       context busy is ignored, and the job completes with its own result. A
       second RESUME posted with the first completes CTX_NOT_FREE.
     - 4
   * - top_ctx_expiry_resume
     - Expiry by ``CTX_TIMEOUT`` with the context read parked 300 cycles before
       and free 100 cycles after, with a ``MAL_RESUME_MASK`` RESUME in between
       that must not stop the timer, RESUME after expiry from the parking queue
       and from another, a new timer after a second park, and RESUMEs claimed
       near the expiry. The claim cycle of those cannot be placed from the
       testbench, so each accepts exactly the decoded result or CTX_EXPIRED,
       with ``IRQ_STATUS.CTX_EXPIRED`` left unchecked.
     - 4
   * - top_ctx_busy_pass
     - ``CTX_RELEASE``, and ``CTX_TIMEOUT`` lowered to 1, each written while
       a RESUME pass of the context is open on the bth_gmd link. A third
       RESUME, of all 32 check symbols, is claimed about 70 cycles after its
       context parks under a ``CTX_TIMEOUT`` of 250, and the context is read
       150 cycles into its pass, more than 300 cycles after the park. Each
       context must read busy, ``CTX_EXPIRED`` must stay clear and each
       RESUME must complete with its own result. The RESUME that parks again
       under the timeout of 1 must then expire at once, and its next RESUME
       complete CTX_EXPIRED. Last, a context freed by a hard-corrected RESUME
       is released and claimed by a DECODE with ``PARK`` while that RESUME's
       dropped pass still runs, and the word parks and resumes.
     - 4
   * - top_ctx_reset
     - Reset with contexts parked on two queues, every context free after
       it, RESUMEs of the old contexts CTX_NOT_FREE, the contexts parked and
       resumed again
     -
   * - top_abort_status_err
     - Abort written once a record's status write is sent and 300 cycles
       before its error response. The queue drains to DISABLED with
       ``QERR``, ``ABORT_DONE``, ``ERR_ADDR`` and ``ERR_INFO`` set and
       ``CONS`` at the failed record, then restarts, while another queue runs
       undisturbed.
     -
   * - top_enable_clear
     - ``ENABLE`` cleared with jobs in flight, then set again
     -
   * - top_prod_during_fetch
     - ``PROD`` written once for every descriptor with no APB idle cycles
       while earlier descriptors of the queue are read, with slow and
       stalled reads, on two queues, and again with the ring wrapping.
       Every descriptor must run exactly once.
     -
   * - top_irq_w1c_race
     - W1C of ``DONE[q]`` swept one cycle per job across the cycle the
       job's status record sets it. ``o_irq`` on both sides of the edge at
       which bth_regs takes the write tells whether the bit was already set,
       and ``IRQ_STATUS`` must then read cleared, or still set when the set
       came in that cycle or later. The testbench finds the write's cycle
       (the cycle before ``o_pready`` rises, as the specification states) from the
       same register-block signal that the cover point reads.
     -
   * - top_profile_rewrite
     - Profile rewritten between two pairs of queued soft jobs, each decoded
       with the copy taken when it was accepted. top_ctx_profile_rewrite
       covers the rewrite between a DECODE and its RESUME, and
       top_profile_copy_race the rewrite in the cycle of the copy.
     - 10
   * - top_profile_copy_race
     - ``FIRST_ROOT`` rewritten one cycle later for each ENCODE job across
       the cycle the job copies its profile. Each output must be the
       codeword of the old or the new root. A job whose copy cycle meets the
       write, found by the cover point's reference into bth_cmdq, must get
       the old root, and the jobs must change from the new root to the old
       one exactly once.
     -
   * - top_queues_complete_race
     - A malformed descriptor on queue 0 posted one cycle later per pair
       behind an ENCODE on queue 3, so that the check stage and the datapath
       complete together at least once. Every record and the order of each
       queue are checked.
     -
   * - top_resume_read_err
     - SLVERR, DECERR and EXOKAY on the ``SRC`` or ``REL`` read of RESUMEs
       under policies 1 and 2, some with positions still held back after
       them, beside hard and soft traffic on another queue. Each completes
       DATA_READ_ERR with nothing written and frees its context, although
       the combined word of the policy 1 RESUMEs is hard-correctable. A later
       RESUME of such a context completes CTX_NOT_FREE, and a DECODE with
       ``PARK`` takes it again.
     -
   * - top_resume_write_err
     - SLVERR and DECERR on the whole ``DST`` buffer or its last burst of
       RESUMEs that the hard path corrects, of RESUMEs that the soft
       decision corrects, and of a soft-decided DECODE, beside hard DECODEs
       on another queue. Each completes DATA_WRITE_ERR with one record after
       its writes, its soft pass must still come on the link, and every
       context ends free.
     -
   * - top_ctx_status_err
     - Write responses 200 cycles late. A DECODE with ``PARK`` that would
       park gets SLVERR on its status write, and a second one drains behind
       it. Both contexts end free. Then a DECODE with ``PARK`` of another
       queue is rung as soon as the record of the job that holds its
       context is in memory, and that record's write fails. The held claim
       must get the context, park, and resume. A RESUME rung as soon as
       the FAILED_PARKED record of its context is in memory, whose write
       then fails, must get no context and run no soft pass.
     - 17
   * - top_abort_held_claim
     - Write responses 300 cycles late. A RESUME rung as soon as the
       FAILED_PARKED record is in memory, and later a DECODE with ``PARK``
       rung as soon as the record of the hard-corrected word that held the
       context is in memory, are held, and their queue is aborted 100
       cycles after the doorbell. Each held job completes ABORTED and its
       context ends free, while another queue completes its ENCODEs.
     - 17
   * - top_held_claim_release
     - Write responses 300 cycles late. A ``CTX_RELEASE`` written 100
       cycles after the doorbell of a held RESUME must find the context
       busy and be ignored. A second held RESUME meets a ``CTX_TIMEOUT`` of 3
       cycles and must still get its context, because with no other
       descriptor waiting the claim is decided in the first cycle the
       context is parked. Both RESUMEs decode and
       ``IRQ_STATUS.CTX_EXPIRED`` stays clear.
     - 17
   * - top_resume_no_stall
     - Queue 3 posts RESUMEs of four parked contexts back to back while the
       soft queue holds six words of queues 1 and 2 that fail hard and
       soft. Two contexts have policy 1 and RESUMEs that fail hard, and two
       have policy 2. Queue 0 then posts three hard DECODEs one at a time,
       and each must reach its first ``o_awvalid`` within 900 cycles of its
       doorbell (see below).
     - 16, 19
   * - top_park_race
     - Write responses 200 cycles late. A RESUME rung as soon as the
       FAILED_PARKED record of its DECODE with ``PARK`` is in memory, a DECODE
       with ``PARK`` rung as soon as the record of the hard-corrected word that
       held its context is in memory, and a RESUME rung as soon as the
       record of a RESUME that parked again is in memory. Each claim meets
       its context busy with the status write unanswered, and must wait for
       the park or the free and then decode. An ENCODE on queue 1 posted
       during the wait must complete.
     - 17
   * - top_held_claim_latency
     - Queue 3 parks a context with a DECODE whose status write is answered
       400 cycles late, and rings its RESUME as soon as the FAILED_PARKED
       record is in memory, so the claim is held until that response. Sixty
       cycles after that doorbell queue 0 posts a hard RS(255,223) DECODE,
       whose status record must reach ``o_awvalid`` within 691 cycles of its
       doorbell (see Performance). Three rounds, with words of 0, 8 and 16
       errors. A held claim that stopped acceptance on every queue would
       fail the test.
     - 20
   * - top_held_claim_baseline
     - The traffic of top_held_claim_latency, except that each RESUME names
       a context that parked long before, so no claim is held. It measures
       the queue 0 figure that sets the bound of both tests.
     - 20
   * - top_soft_accept_limit
     - The 20-errors case of the finding, d-1 erasures with no errors, and
       too many errors, each with ``ACCEPT`` = 0 and 0x1FFF
     - 1
   * - top_soft_odd_check
     - RS(255,224) with 16 errors, one at the least reliable symbol, which
       only the attempt with one erasure corrects
     - 9
   * - top_n256
     - ENCODE and DECODE with n = 256, the extension in error, erased and
       held back
     - 14
   * - top_reset_first_access
     - Reset of 8 cycles, then an APB access in the first cycle after it
     -
   * - top_reset_traffic
     - Reset at random cycles under traffic on four queues, then a full run
     - 6
   * - top_reset_soft_pass
     - Reset in mid soft pass, then an APB access in the first cycle after
       it and a soft job at once
     - 6

The findings on budgets (7, 8, 11, 12 and 13) are covered by the perf tests.
top_soft_correct and top_soft_tail_wrong also cover finding 1, and
top_ctx_profile_rewrite finding 10. Finding 15 is covered by
top_resume_hard_first and top_resume_policies, finding 18 by
top_resume_chain_full, and finding 19, the soft queue's payload RAM, by every
top-level test of the soft path or of RESUME. The perf tests that cover
findings are listed under Performance.

Three cases of the specification's table of requests that meet depend on
one exact cycle that a scenario cannot place: a RESUME in the cycle its
context expires, a RESUME in the cycle its context is released, and an
abort in the cycle a job completes. The first two are placed by the directed
steps of the ctx unit test. The third is counted by
cov_abort_complete_same_cycle, which top_abort_fetched, top_abort_hdd,
top_abort_soft_queue, top_abort_status_err and top_random_mix hit, and
every outcome is checked against the two results that the specification
allows.

Hard-path cases of the second review
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checks
   * - top_hard_d1_error
     - s = d-1 by threshold with a nonzero syndrome fails under policy 0, on
       RS(255,223), RS(255,224) and a punctured RS(80,68), also with every
       erased symbol right and one reliable symbol wrong
   * - top_hard_d1_error_soft
     - The same case under policy 1 on RS(255,223) with ``ERASE_THRESH`` =
       4 and ``ACCEPT`` at its reset value. The 32 symbols under the
       threshold are right and one symbol above it is wrong, so the hard
       path fails and the soft path decides. Three words have the erased
       symbols at reliability 3 and the others at 15, which puts the word
       sent under the acceptance limit, and three draw the reliabilities
       at random, 0 to 3 and 4 to 15. Every result is compared with the
       model.
   * - top_hard_bm_length
     - Syndromes (x, 0, ..., 0), built by adding a word with that syndrome
       to a codeword, fail
   * - top_hard_erased_right
     - An erased symbol that was right, with other errors, is corrected with
       a zero value at that position
   * - top_hard_zero_syndrome_erased
     - A codeword with threshold erasures up to and beyond d-1 gives OK with
       ``ERASURES`` s

Special cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Case
     - Test
     - Stimulus
   * - Reliability ties
     - top_soft_ties
     - Words with runs of equal reliability across the tail boundary and
       inside it
   * - n = 256 with evaluation at zero
     - top_n256, top_soft_n256
     - The extension symbol wrong, erased and held back, in the tail with
       its location 0
   * - Long runs of zero discrepancy
     - top_soft_zero_disc
     - Errors only in the head with the least reliable symbols right, and one
       error at tail lane 5, 20 or 31
   * - d-1 erasures with no errors
     - top_soft_d1_clean, top_hard_zero_syndrome_erased
     - Every check symbol held back with a clean word, a quarter of them held
       back with the rest of the tail right, and d-1 threshold erasures with a
       clean word
   * - The 32 least reliable symbols wrong
     - top_soft_tail_wrong
     - RS(255,223) with ``ACCEPT`` = 0 on both sides of 15d and with 0x1FFF
   * - Too many errors
     - top_too_many_errors, top_soft_too_many
     - More errors than any attempt can correct, flagged FAILED with nothing
       written, on both paths
   * - Every check symbol held back
     - top_hard_all_held
     - Hard failure, then the soft result


Two soft engines
~~~~~~~~~~~~~~~~

These tests run on a build with two soft engines, which you make by adding
``ENGINES=2`` to the make call, for example
``make test-top ENGINES=2 TESTS=top_eng_failed_held``. The Makefile lists
in ``TOP_TESTS_ENGINES2`` every top-level test with a soft pass, the tests
of the core busy, reset and the Q-Channel, and the tests below, and
``make test-top ENGINES=2 'TESTS=$(TOP_TESTS_ENGINES2)'`` runs them all.
``make test`` runs them as well, on a build of their own without coverage
(``build/top-e2``), beside the tests of the one-engine build. A test that
needs two engines starts with a step that fails on a build with one.
top_eng_resume_hard_first and top_eng_qchannel_dropped need none and are
also in ``TOP_TESTS``.

A monitor of the engines (tb_engine_mon) samples the probes of bth_top in
every cycle. These are each engine's offered word and its take
(``queue_head[e]``, ``sort_req_valid[e]``, ``sort_req_ready[e]``,
``resume_req_valid[e]``, ``resume_req_ready[e]``), its pass count
(``engine_passes[e]``), its gate enable (``g_soft[e].u_soft.clk_enable``)
and the grant of the output arbiter of bth_sel (``u_sel_out.grant``). It
fails a test when a word of context c is taken by another engine than c mod
N, when a word is taken through the wrong port or while its engine's gate
is closed, when both engines offer one tag, when a pass count rises by more
than the takes or is not zero in the first cycle after reset, and when the
grant moves or a beat of another tag appears inside an output job. The
steps of each test then check the takes of each engine, one outcome for
every pass that is not dropped, each status record written once, and the
case of the test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - top_eng_soft_always
     - 46 words of four codes on two queues, from the channel at 4.5 to
       5.5 dB and with unreliable errors, all under policy 2. Both engines
       must take words and hold passes together for at least 3,000
       cycles.
   * - top_eng_resume_chains
     - Eight RS(255,223) words and six short words park in even and odd
       contexts, and rounds of RESUMEs bring their held-back symbols until
       each decodes or holds nothing back. Every pass of a context must
       run on engine c mod 2, and each context's passes are counted against
       the model.
   * - top_eng_resume_hard_first
     - RESUMEs of contexts 2 to 7 under policy 1 that the hard path
       corrects while their soft passes, which fail, queue on the engine of
       their context. On each engine at least one pass must still run 20
       cycles or more after the hard write-out of its job, exactly these
       passes must end without an outcome of their own, every record must
       be written once, and the freed contexts must take new words at once.
       The test has no step that needs two engines.
   * - top_eng_pinned_wait
     - Six words park in even contexts of engine 0. Queue 1 resumes all six
       and posts a DECODE with ``PARK`` in context 12, which fill engine 0,
       then queue 0 posts a DECODE with ``PARK`` in context 8 and queue 2
       ten short words without a context. A queue 2 word must be taken by
       engine 1 while the context 8 word waits for engine 0, and every
       context word must run on engine 0.
   * - top_eng_abort_both
     - Abort of queue 1 while each engine holds a pass of it, with queue 3
       undisturbed. Both pass counts must return to zero, and after the
       restart more words than there are stream slots must pass on both
       engines. Then RESUMEs of contexts 0 and 1 are aborted while each
       runs on its engine, and both must complete ABORTED and free their
       contexts.
   * - top_eng_reset_both
     - Reset while both engines are in mid pass, first with words without a
       context and then with words in contexts 0 to 3. Both pass counts
       must read zero in the first cycle after reset, no word may be
       offered, no context may be kept, and the next words must decode on
       both engines.
   * - top_eng_ctx_other_engine
     - Release and expiry of parked contexts of one engine while the other
       engine runs a pass of its own context, then the same with the engines
       swapped. The running pass must go on and decode right, RESUMEs of the
       lapsed contexts must complete CTX_EXPIRED, and new words parked in
       them must resume right.
   * - top_eng_failed_held
     - Words that fail without a context wait at the output arbiter with
       only their outcome beat while the other engine writes out 28 data
       beats of a corrected word, with the gates as built. At least one
       outcome-only job must reach the output right after another engine's
       data, every pass must write one outcome on the engine that took it,
       every record must be written once, and more words than there are
       word store slots must follow on both engines.
   * - top_eng_qchannel_dropped
     - Six RESUMEs of even and odd contexts under policy 1 that the hard
       path corrects. Once every record is answered and the queue has
       drained, an engine must still hold a pass and a quiescence request
       must be denied. It must be accepted only once every engine is idle,
       and the core clock must never stop while a soft unit is busy. The
       test has no step that needs two engines.
   * - top_eng_status_order
     - Queues 1 and 3 each post long RS(255,223) words followed by short
       RS(32,24) words without a context, so a short word passes a long one
       on the other engine. The records of each queue must be written in
       posting order, and at least two pairs of each queue must have left
       the engines in the other order than their takes.

The table gives one run at seed 1, made outside CI on the RTL and testbench
of commits 1f4445f, c6d8b36 and 03ef225 taken together. The clean
``.ci/run`` of commit 330b4a7, which holds all three, then passed every test
of ``TOP_TESTS_ENGINES2`` at two engines (70 with top_regs_access) and the
two tests above at one engine, with the same perf_soft, perf_resume and
perf_capacity figures.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Test or run
     - Result
     - Notes
   * - ``make test-top ENGINES=2 'TESTS=$(TOP_TESTS_ENGINES2)'``
     - 69 pass
     - every test of the list, the ten tests above among them
   * - ``make test-top ENGINES=2 TESTS=top_regs_access``
     - pass
     - ``CONFIG`` read 2, before and after writes with every strobe
   * - top_eng_failed_held
     - pass
     - 4 outcome-only jobs reached the output right after the other
       engine's data. The test also passed with the output beat term taken
       out of the gate enable of bth_soft (one run of that change on the
       RTL of commit 342f67a), because bth_sel's busy output stays high
       while its output FIFO holds a beat. It therefore cannot fail on
       that term alone.
   * - top_eng_qchannel_dropped
     - pass
     - The request was denied while the engines held 1 and 3 dropped
       passes, and accepted once both were idle.
   * - top_eng_resume_hard_first
     - pass
     - The passes of contexts 2 to 7 ran on for 62 to 193 cycles after the
       hard write-out of their jobs.
   * - top_eng_pinned_wait
     - pass
     - The context 8 word waited on engine 0 from cycle 3,124 to 3,460, and
       engine 1 took all 10 words of queue 2 meanwhile.
   * - perf_soft, perf_capacity, perf_resume
     - pass
     - The second word of perf_soft's last pair ran on engine 1 and was
       decided 794 cycles after its last read beat. perf_capacity gave
       0.967 symbols per cycle (25,500 symbols in 26,364 cycles), and the
       resume latency to the first ``o_awvalid`` was 220 to 264 cycles.
   * - ``make test-top 'TESTS=$(TOP_TESTS) top_eng_resume_hard_first
       top_eng_qchannel_dropped'`` at one engine
     - 90 pass
     - on commits fdf7e82, 675bc9e, 60e184d and 9fb37fc, which differ
       from the set above by a formatting change of bth_soft and one check
       of the engine monitor
   * - ``make test-sort``
     - pass
     - At two engines 4,000 words in 14,001 cycles with 880 give-ways, 86
       stranded words, 126 moves on a tie, 140 ties won by engine 1 and 55
       moves above the fewest passes. At one engine 4,000 words in 20,247
       cycles with 709 give-ways.
   * - ``make test-hdd``, ``make test-ctx``, ``make test-regs``
     - pass
     - bth_hdd took 311 and 310 RESUME requests of the two engines, 479 of
       them while the other engine's request waited
   * - soft_queue proof (``make formal-job-soft_queue``)
     - pass
     - prove and cover tasks

The soft queue's rules are also checked by the sort unit test at one and at
two engines and by the proof soft_queue, the engines' hard decision
requests and verdict queues by the hdd unit test, the priority readers of
the word store by the ctx unit test and ``CONFIG`` by the regs unit test,
which builds one engine only.
``make perf-soft ENGINES=2`` times a pair of words on the two engines and
``make perf-capacity`` measures the rate of both builds (see Performance).


Performance
-----------

Each perf test runs from its make target and prints the figure next to its
target. The workloads and the way each figure is measured are given in the
interface specification, section Performance, except for perf_capacity
and the last pair of perf_soft with two soft engines, which are described
below.

perf_resume parks four RS(255,223) words with the last 8 check symbols held
back, policy 1 and ``ERASE_THRESH`` = 15, then resumes each with the 8
symbols right at reliability 15, so the RESUME decodes. Two words carry 14
and 16 errors at reliability 15, and the hard path corrects their RESUMEs.
The other two carry 14 and 13 errors and 5 and 7 right symbols at
reliability 14, which the threshold erases, so their RESUMEs fail hard and
the soft decision stands. Only the figure of the specification is held to
the target, because a RESUME does not pass through bth_syn. The cycles to
the decision offered by bth_sel are printed beside it.

top_resume_no_stall holds each queue 0 word to 900 cycles from the ``PROD``
write to its first ``o_awvalid``, and times a first word the same way on the
idle block. On an idle block the hard path takes the descriptor read and the
data reads at a latency of 40 cycles, 255 symbols at one a cycle, the
Berlekamp-Massey stage of 2(d-1)+16 = 80 cycles and the correction at one
symbol a cycle, about 700 cycles. The other 200 cycles cover the input of
the RESUME ahead of the word on the stream and the hard decisions of the
RESUMEs ahead of it in bth_hdd. A word that waited for a RESUME's soft pass
would also wait for the rest of the pass in the engine and for the
RESUME's own pass. The first queue 0 word is posted once the block has read
the input of the second RESUME, so that both RESUMEs are issued ahead of it.

top_held_claim_latency and top_held_claim_baseline time each queue 0 word
from the ``PROD`` write to the ``o_awvalid`` of its status record. The
testbench gives the status write of the DECODE with ``PARK`` in each round a
write response 400 cycles after its last data beat. Every response behind it
waits as well, because the block uses one AXI ID. The queue 0 word starts
its writes after that response, and the same run with a 40-cycle response
gives the same figures, so they do not wait on it. Without a held claim
the word with no error takes 464 cycles and the words with 8 and 16 errors
take 591 and 590 cycles (``make test-top TESTS=top_held_claim_baseline``,
seed 1). The bound of both tests is the largest of these, 591 cycles, plus
a margin of 100 cycles for the input of the RESUME that shares the stream,
so 691 cycles. A held claim that stopped acceptance on queue 0 would add
about 300 cycles, the rest of the 400-cycle response after the doorbell.

perf_soft posts its words one at a time with the soft engine idle, then two
pairs of adjacent words. The worst case is an RS(255,223) word with the 32
least reliable symbols wrong and ``ACCEPT`` = 0x1FFF, so the word runs through
the whole decision. Soft words of other profiles are placed between these
worst-case words, so that a first pass follows a pass of another profile.
Every word except the one of profile 1 has its d-1 least reliable symbols
wrong, and every profile runs policy 1.

.. list-table::
   :header-rows: 1
   :widths: 10 34 56

   * - Profile
     - Code
     - Words timed
   * - 0
     - RS(255,223), b = 0, ``ACCEPT`` = 0x1FFF
     - Four alone, three of them after a word of another profile, and a
       pair of two
   * - 1
     - RS(255,223), b = 0, ``ACCEPT`` = 0
     - One alone with 40 errors, which no attempt accepts
   * - 2
     - RS(255,223), b = 112, ``ACCEPT`` = 0x1FFF
     - One alone, and the second of a pair after profile 3
   * - 3
     - RS(200,168), b = 0, ``ACCEPT`` = 0x1FFF
     - One alone, and the first of a pair
   * - 4
     - RS(255,239), b = 0, ``ACCEPT`` = 0x1FFF
     - One alone

Each word gets two figures: the one of the specification, and the decision
latency inside the block, from the last symbol into bth_syn to the first
beat that bth_sel offers to bth_dma for the word's own job. bth_sel drops
its valid between the beats of a job, so the testbench takes as the first
beat of a job the first beat offered after reset or after the outcome beat
of the job ahead. It matches that beat to the word by the tag of the word's
header into bth_syn, in the order of the soft queue, and a word with no
matching beat fails the test. The testbench reads both figures through
hierarchical references into bth_top, which it uses for measurement only. A
word alone must stay within the target, and the second word of a pair within
twice the target. The status record and output of every word are checked
against the model, and the link monitor matches every soft pass.

In a build with two soft engines (``make perf-soft ENGINES=2``) the last
pair, two worst-case words of profile 0 posted together while both engines
are idle, has limits of its own. Each word must be decided within 1,200
cycles and the second word within 900 cycles, by both figures and by the
cycles from its last read beat to its decision, and the second word's pass
must run on the other engine. The testbench takes the engine of a word from
the take of its head register of the soft queue (``queue_head[e]`` while
``sort_req_valid[e]`` and ``sort_req_ready[e]`` are high in bth_top), matched
by tag between the word's last symbol into bth_syn and its decision. Each
word of the pair is matched to the first decision with its tag, because two
engines can decide out of order. In a build of one engine the pair keeps
the limits of 1,200 and 2,400 cycles. ``make perf-soft`` fails when the run
does not report the engine count it was asked for, and with two engines
also when the second word was not timed.

The table gives the figures of commit 1353334 from ``make perf-soft`` at
seed 1. With ``SEED=2`` and ``SEED=3`` every figure is within 7 cycles of
these. Earlier figures of the queued words to the decision were taken
against a later beat of the word ahead and are replaced by these.

.. list-table::
   :header-rows: 1
   :widths: 10 10 26 18 18 18

   * - Word
     - Profile
     - Timed as
     - Last read beat to first ``o_awvalid`` (cycles)
     - Last symbol into bth_syn to decision (cycles)
     - Limit (cycles)
   * - q0.0
     - 0
     - alone
     - 806
     - 710
     - 1,200
   * - q0.1
     - 1
     - alone, no attempt accepts
     - 739
     - 660
     - 1,200
   * - q0.2
     - 2
     - alone
     - 801
     - 709
     - 1,200
   * - q0.3
     - 0
     - alone
     - 809
     - 710
     - 1,200
   * - q0.4
     - 3
     - alone
     - 738
     - 636
     - 1,200
   * - q0.5
     - 0
     - alone
     - 803
     - 710
     - 1,200
   * - q0.6
     - 4
     - alone
     - 565
     - 471
     - 1,200
   * - q0.7
     - 0
     - alone
     - 806
     - 710
     - 1,200
   * - q0.8
     - 3
     - first of a pair
     - 746
     - 645
     - 1,200
   * - q0.9
     - 2
     - second of a pair
     - 911
     - 817
     - 2,400
   * - q0.10
     - 0
     - first of a pair
     - 817
     - 723
     - 1,200
   * - q0.11
     - 0
     - second of a pair
     - 998
     - 902
     - 2,400

With two engines the last pair meets its limits. The table gives the
figures of ``make perf-soft ENGINES=2`` on commit 4abc1a9 at seed 1, with
the cycles from the last read beat to the decision beside the two figures
above. With ``SEED=2`` and ``SEED=3`` every figure is within 3 cycles of
these, and the words run on the same engines. The second word takes about
as long as a word alone, because its pass starts on the idle engine 1 as
soon as its hard decision fails.

.. list-table::
   :header-rows: 1
   :widths: 10 10 16 16 16 16 16

   * - Word
     - Engine
     - Last read beat to first ``o_awvalid`` (cycles)
     - Last symbol into bth_syn to decision (cycles)
     - Last read beat to decision (cycles)
     - Limit (cycles)
     - Limit with one engine (cycles)
   * - q0.10
     - 0
     - 818
     - 724
     - 798
     - 1,200
     - 1,200
   * - q0.11
     - 1
     - 814
     - 718
     - 794
     - 900
     - 2,400

perf_capacity gives the rate of the soft path with one and with two soft
engines. It posts
100 back-to-back RS(255,223) DECODE jobs on one queue at the use-case-1
channel point, with policy 2 so that every word takes the soft path,
``ACCEPT`` at 0x1FFF and a memory latency of 40 cycles. At the reset
``ACCEPT`` no candidate of these channel words is accepted (see Channel), so
every word would complete FAILED and the run would leave out the correction
and write-out of a word. With 0x1FFF the soft decision corrects all 100
words. The rate is counted over the window of perf_hard, 100 x 255 symbols
divided by the cycles from the first descriptor read address to the last
status write response, so the two figures compare. The testbench also
records the cycle in which bth_dma takes each outcome beat from bth_sel,
which is one beat for every soft word, and prints the mean and the largest
gap between them. The hard path hands over words faster than the engine
finishes them, so the soft queue is not empty after the first word and a gap
is the time the engine takes for one word. The test fails when a status
record or ``DST`` byte differs from the model, when the link monitor misses
a pass, on the poll timeout or the cycle watchdog, and when the window or
one of the 100 outcome beats is missing.

The requirements ask for at least 0.95 symbols per cycle with two soft
engines and give no figure for one. ``make perf-capacity`` builds and runs
the test with one engine and then with two, prints both rates, and fails
when the two-engine rate is below 0.95 or when a run does not report the
engine count it was asked for. The one-engine run prints "no target" beside
its figures, and ``make test`` runs the test with one engine only. The
table gives the figures of one engine for commit d409eeb with the
``ACCEPT`` of 0x1FFF, from ``make perf-capacity``, with ``SEED=2`` and
``SEED=3`` for the other seeds.

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 18 18 18

   * - Seed
     - Window (cycles)
     - Symbols per cycle
     - First outcome (cycles)
     - Mean gap (cycles)
     - Largest gap (cycles)
   * - 1
     - 42,032
     - 0.606
     - 918
     - 414.3
     - 456
   * - 2
     - 42,201
     - 0.604
     - 921
     - 416.0
     - 456
   * - 3
     - 42,190
     - 0.604
     - 925
     - 415.8
     - 457

The first outcome is counted from the first descriptor read. Over the
window one engine takes about 420 cycles per word, against 257 cycles per
word for perf_hard on the same RTL (0.991 symbols per cycle), so the soft
path runs at 0.61 times the hard path's rate. With the reset ``ACCEPT``,
where every word fails, the same run gave 0.772 symbols per cycle and a mean
gap of 324.5 cycles at seed 1. The test takes about 12 s (9 s to generate
and 3 s to run), so it is an entry of ``TOP_TESTS`` and runs in
``make test``.

With two soft engines the rate meets its target. The table gives both runs
of ``make perf-capacity`` on commit 4abc1a9 (the two-engine RTL of commit
3b702b5) at seeds 1, 2 and 3. The one-engine windows on that commit are
within 5 cycles of those above. With two engines the mean gap is about the
257 cycles per word of perf_hard, so the hard path now sets the rate, and
the window is longer than perf_hard's mostly by the soft latency of the
last word.

.. list-table::
   :header-rows: 1
   :widths: 10 10 16 16 16 16 16

   * - Seed
     - Engines
     - Window (cycles)
     - Symbols per cycle
     - First outcome (cycles)
     - Mean gap (cycles)
     - Largest gap (cycles)
   * - 1
     - 1
     - 42,036
     - 0.606
     - 919
     - 414.3
     - 456
   * - 1
     - 2
     - 26,364
     - 0.967
     - 924
     - 256.0
     - 467
   * - 2
     - 1
     - 42,198
     - 0.604
     - 919
     - 416.0
     - 456
   * - 2
     - 2
     - 26,364
     - 0.967
     - 924
     - 256.0
     - 441
   * - 3
     - 1
     - 42,195
     - 0.604
     - 926
     - 415.9
     - 457
   * - 3
     - 2
     - 26,553
     - 0.960
     - 931
     - 257.8
     - 447

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Test
     - Make target
     - Also covers
   * - perf_hard
     - ``make perf-hard``
     -
   * - perf_soft
     - ``make perf-soft``
     - findings 7, 8 and 12 (interleaved profiles of other b, n and d, 32
       least reliable symbols in error, the queued cases) and 19
   * - perf_resume
     - ``make perf-resume``
     - findings 7, 11, 15, 16 and 19
   * - perf_capacity
     - ``make perf-capacity``
     - the rate of one soft engine, and of two against 0.95 symbols per
       cycle
   * - perf_toggle_hard, perf_toggle_soft, perf_toggle_soft_clean
     - ``make perf-toggle``, also run by ``make test``
     - findings 13 (both references) and 19
   * - synth
     - ``make synth``
     -
   * - gl
     - ``make gl``
     - finding 6 (reset of the netlist from X, see Gate-level runs)

``make perf-toggle`` builds tb_top a second time with Verilator toggle
coverage and runs perf_toggle_hard (error-free words, policy 1),
perf_toggle_soft (the use-case-1 channel point, policy 2) and
perf_toggle_soft_clean (error-free words, policy 2) in it, side by side.
Each run covers 200 RS(255,223) words on one queue. ``make test`` runs the
same target at seed 1 as one entry of the test stage (``perf-toggle`` in its
summary), so the stage fails when the ratio is above 20% or when the soft
path wakes on error-free words. The target also fails when a coverage file
is missing or unreadable, a count is zero, or the flop list and the toggle
points do not match, and it gives no ratio while bth_top has no
``g_soft[0].u_soft.u_sel``.

The error-free run carries ``+SOFT_IDLE_CHECK``. A monitor bound into
bth_top then fails the test when ``i_enable`` of ``u_soft_gate`` or
``o_busy`` of ``u_sort``, ``u_newt``, ``u_gmd`` or ``u_sel`` in any engine
(``g_soft[e].u_soft``) is high out of reset. It finds these instances by
name through probes bound into their modules, and it fails at the first
clock after reset when one of them is missing. The run goes on past the
monitor's errors, so its count is still printed, and the target then fails.

While the toggle build compiles, ``scripts/flop_list.tcl`` reads bth_top
into Yosys with ``SYNTHESIS`` defined and one module per instance, runs proc,
and writes the Q wire of every flop and every memory to
``build/toggle/flops.il``. The counting script sums the toggles of exactly
these bits, with the reset, the register setup and the polling, and divides
them by the symbols of the run. The following rules decide what counts:

- A flop whose output drives nothing in its module is left out, because
  synthesis removes it. These are the last lane of ``lane_x_r`` in
  bth_sel_fix, ``issued_r`` in bth_cmdq_tags, ``r_last_q`` in bth_dma_rd
  and a variable local to one block of bth_gmd_tail. A flop that drives only
  an output port which the parent leaves open is still counted.
- Registers inside an ``ifndef SYNTHESIS`` block serve the assertions only
  and are not counted.
- A memory with a write port counts with all its bits, such as the storage
  of bth_fifo and the slot arrays of bth_cmdq_fetch. The case tables that
  proc turns into ROMs are not counted.
- A bth_ram_sp, bth_ram_sp_masked or bth_ram_tp instance of more than 4,096
  bits is an SRAM macro in silicon, so neither its contents nor its read
  register are counted. Every RAM instance in bth_top is such a macro.
- Wires, ports that no flop drives and the testbench are never counted.

Each Yosys module name carries its instance path, which is the Verilator
scope below ``tb_top.u_dut``. Verilator writes the points of every instance
of one module specialization once, summed, under a scope with ``*`` where
the instance paths differ. The syndrome lanes ``u_syn.u_synd_lanes`` and
``g_soft[0].u_soft.u_ctx_resume.u_build.u_synd_lanes``, for example, appear
once as a scope with ``*`` in place of the part where the two paths differ. The script matches such a scope against the
instance paths of that module, and the per-instance table shows it as one
instance. A point belongs to the flop signal whose name is
the longest prefix of its own, so struct members (``item_r.ext``), array
bits (``mem_r[3][7]``) and generate scopes (``g_flops.rdata_r``) map to
their flop. Every listed flop signal must have toggle points, and every
counted signal must have exactly as many toggle bits as the signal in the
design has bits. Where only some bits of a packed array are flops, the point
indices are turned into bit numbers and only those bits are counted. The
script prints the signals named like registers that hold no flop.

``SEED`` (1 unless you set it) seeds the words of the three runs and the X
initialization of the simulation. Every seed writes the same folders, so run
one seed after another. The table gives the figures of ``make perf-toggle
SEED=1``, ``SEED=2`` and ``SEED=3``, run one after another on commit 3418c9b,
whose RTL is that of the release. Each run passed. The counts are toggles
per symbol, and each ratio divides the policy 1 count by the policy 2 count
to its left.

.. list-table::
   :header-rows: 1
   :widths: 8 16 16 12 16 16 16

   * - Seed
     - Policy 1, error-free
     - Policy 2 at 5.0 dB
     - In ``u_gmd``
     - Ratio, target at most 20%
     - Policy 2, error-free
     - Ratio, reported
   * - 1
     - 216.8
     - 1,203.5
     - 783.9
     - 18.0%
     - 310.2
     - 69.9%
   * - 2
     - 216.9
     - 1,162.5
     - 747.9
     - 18.7%
     - 310.2
     - 69.9%
   * - 3
     - 216.8
     - 1,150.3
     - 736.7
     - 18.8%
     - 310.2
     - 69.9%

On the RTL before the RESUME changes, seeds 2 and 3 gave 19.4% and 19.6%
against 18.7% at seed 1, with the policy 1 count at 225.4 to 225.5 toggles
per symbol and the soft-always count moving from 1,149.8 to 1,203.0 with the
channel words. The figures before the flop list (18.3% to 19.2% at seeds 1
to 3) took every signal with an ``_r`` suffix, the registers of the
assertions included, and missed the flops named otherwise, such as ports and
``_q`` stages.

Verilator 5.052 counts the toggles of a signal wider than 64 bits wrongly.
Its counter runs the bit loop of every 32-bit word to the end of the signal,
so each word's changes are also added to the bits of every word above it.
The toggle build therefore compiles against a copy of Verilator's runtime
headers in ``build/toggle/verilator-root`` with that loop bounded to its
word, made by ``scripts/toggle_root.py``, which fails when the header no
longer holds the expected loop. Figures taken before this fix (19.5% to
20.4%) counted the upper words of wide registers such as the input beat of
bth_dma several times over.


Short codes
~~~~~~~~~~~

top_short_codes holds 25 codes to the short-code rule of the interface
specification, section Performance, at most L = max(n, 2(d-1)+16, 32) cycles
per word over 200 back-to-back DECODE words of one profile. Half the words of
each code are error-free and half carry 1 to t errors, except in RS(16,14),
RS(40,8) and RS(64,48), whose words carry 0 to 1, 0 to 16 and 0 to 8 errors.
The test is known failing with scope ``rate``, so any error other than a
missed rate fails it. The table gives the cycles per word of commit 3fb95de
at seeds 1 and 2, from ``make test-top TESTS=top_short_codes``.

.. list-table::
   :header-rows: 1
   :widths: 16 22 10 14 14 12

   * - Code
     - L, and the term that sets it
     - n - L
     - Seed 1
     - Seed 2
     - Rule
   * - RS(32,24)
     - 32, n
     - +0
     - 34.145
     - 34.145
     - missed
   * - RS(36,26)
     - 36, n
     - +0
     - 38.175
     - 38.180
     - missed
   * - RS(40,28)
     - 40, n
     - +0
     - 42.045
     - 42.210
     - missed
   * - RS(48,40)
     - 48, n
     - +0
     - 50.200
     - 50.070
     - missed
   * - RS(64,48)
     - 64, n
     - +0
     - 66.315
     - 66.315
     - missed
   * - RS(128,96)
     - 128, n
     - +0
     - 130.150
     - 130.615
     - missed
   * - RS(16,14)
     - 32, 32
     - -16
     - 25.460
     - 25.465
     - met
   * - RS(29,27)
     - 32, 32
     - -3
     - 31.090
     - 31.090
     - met
   * - RS(30,28)
     - 32, 32
     - -2
     - 32.045
     - 32.085
     - missed
   * - RS(30,22)
     - 32, 32 and 2(d-1)+16
     - -2
     - 32.030
     - 32.030
     - missed
   * - RS(31,29)
     - 32, 32
     - -1
     - 33.090
     - 33.040
     - missed
   * - RS(33,23)
     - 36, 2(d-1)+16
     - -3
     - 35.165
     - 35.170
     - met
   * - RS(34,24)
     - 36, 2(d-1)+16
     - -2
     - 36.170
     - 36.030
     - missed
   * - RS(35,25)
     - 36, 2(d-1)+16
     - -1
     - 37.175
     - 37.175
     - missed
   * - RS(43,28)
     - 46, 2(d-1)+16
     - -3
     - 45.055
     - 45.235
     - met
   * - RS(45,30)
     - 46, 2(d-1)+16
     - -1
     - 47.045
     - 47.255
     - missed
   * - RS(45,29)
     - 48, 2(d-1)+16
     - -3
     - 47.045
     - 47.050
     - met
   * - RS(46,30)
     - 48, 2(d-1)+16
     - -2
     - 48.265
     - 48.060
     - missed
   * - RS(47,31)
     - 48, 2(d-1)+16
     - -1
     - 49.055
     - 49.055
     - missed
   * - RS(61,37)
     - 64, 2(d-1)+16
     - -3
     - 63.380
     - 63.075
     - met
   * - RS(62,38)
     - 64, 2(d-1)+16
     - -2
     - 64.385
     - 64.380
     - missed
   * - RS(40,8)
     - 80, 2(d-1)+16
     - -40
     - 65.305
     - 63.875
     - met
   * - RS(77,45)
     - 80, 2(d-1)+16
     - -3
     - 79.150
     - 79.495
     - met
   * - RS(78,46)
     - 80, 2(d-1)+16
     - -2
     - 80.495
     - 80.490
     - missed
   * - RS(79,47)
     - 80, 2(d-1)+16
     - -1
     - 81.140
     - 81.490
     - missed

Every code with n >= L - 2 misses the rule and every code with n <= L - 3
meets it. In steady state each word takes n+1 cycles on the input stream of
the hard path, a header beat and n symbols, and the window adds its fill and
drain: the descriptor read, the data reads and the status write at 40 cycles
each, and the depth of the hard pipeline. In every code but RS(16,14) and
RS(40,8), the window took 206 to 323 cycles more than 200(n+1), so the
average lies between n + 2.03 and n + 2.615 cycles per word. It is longest
when the last word of the window has errors, because that word then passes
the Berlekamp-Massey stage and the root search before its status is written.
RS(16,14) takes 25.460 cycles per word, more than n + 3 but within the 32
term, which the specification gives for the descriptor prefetch. In
RS(40,8) the Berlekamp-Massey stage of about 2(d-1) cycles is longer than a
word, and the code takes 65.305 and 63.875 cycles per word against 80.

Gate-level runs
---------------

``make gl`` runs the netlist that ``make synth`` writes, outside CI. It
fails when the netlist is missing or older than a file of the RTL, when the
IHP SG13G2 cell models are missing, or when any of its three runs fails.
The clock gates run the cell library's own model of ``sg13g2_slgcp_1`` in
both simulators. The SRAM macros run the behavioral models in ``dv/gl``,
which follow the pin lists of the Liberty views and the operation tables of
the macro datasheets. A macro model makes a read of a word that the other
port writes on the same edge unknown, because the macros have no conflict
handling, and it takes an unknown enable as a possible access.

.. list-table::
   :header-rows: 1
   :widths: 16 18 66

   * - Run
     - Make target
     - Checks
   * - tb_gl_sram
     - ``make gl-sram``
     - The macro models alone, in Icarus: 2,000 random edges of writes on
       port A and reads on port B against an array in the bench, then
       write-through, an output that holds after a plain write, a read of
       the row written on the edge before, a same-edge conflict, an unknown
       enable that spoils its own row only, and the bit mask.
   * - tb_gl_reset
     - ``make gl-reset``
     - The netlist in Icarus with the cell models (``-gno-specify``), so
       that every flop, latch and SRAM word starts at X. Every input is
       idle and ``i_qreqn`` high, and ``i_rst_n`` is held low for exactly
       RESET_CYCLES_MIN (8) cycles with the clock running. At the end of
       reset every control output must be 0 or 1 and at its reset value,
       and it must stay known for the 64 idle cycles after reset. The same
       bench then runs without reset and must fail.
   * - top_smoke and others
     - ``make gl-smoke``
     - The top-level tests of ``GL_TESTS`` on the netlist in Verilator,
       from random initial state, with the same scenarios, models and
       checks as on the RTL. The default list is top_smoke,
       top_reset_first_access, top_reset_traffic and top_qchannel_reset.

The control outputs are ``o_awvalid``, ``o_wvalid``, ``o_arvalid``,
``o_bready``, ``o_rready``, ``o_pready``, ``o_pslverr``, ``o_irq``,
``o_qacceptn``, ``o_qdeny`` and ``o_qactive``. Their reset values come from
the Reset section of the specification (``o_qacceptn`` high, the others
low). ``o_pslverr`` and ``o_qactive`` are expected low as well, because no
APB access is in progress and a block in reset is quiescent.

Verilator cannot take the cell models as they are, so the smoke run first
has Yosys replace every cell by its Liberty function and flatten the
netlist. A wrapper written by ``dv/gl/gl_wrapper.py`` joins the port bits
that synthesis split back into the buses of ``bth_top``. The cover points,
the link monitor and the soft-idle monitor are bound into units of the RTL,
so the gate-level build leaves them out, and the ``link_wait_offer`` step,
which counts the end beats that the link monitor sees, fails at once there.
The latency and race probes and the engine monitor also look inside
``bth_top``, and ``dv/gl`` holds versions of them that fail the test when a
scenario calls them. Only scenarios without those commands can therefore
run on the netlist.

The Sign-off document, section Gate-level runs, gives the results and times
of ``make gl`` on the netlist of the release RTL, which holds the soft
queue's payload RAM, the claims set aside in bth_cmdq and the registered
abort of bth_ctx_resume, and on three earlier netlists.

The figures below are from an older netlist of 455,427 cells (53,157 flops,
36 SRAM macros and 2 clock gates) that ``make synth`` wrote for the RTL
before the hard decision of a RESUME, the RESUME stream path, the held
context claims and the soft queue's head register were added.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Run
     - Result
     - Time
   * - tb_gl_sram
     - passes, 485 reads checked
     - under a second
   * - tb_gl_reset
     - passes. Every control output is known and at its reset value from
       the first reset edge on, and stays known for the 64 cycles after
       reset. Without reset the bench fails with 459 errors.
     - 68 to 151 s to compile, 57 to 61 s to run, on a shared machine
   * - top_smoke
     - passes, 2 cases checked in 1,133 cycles
     - 439 s to flatten, 1,177 to 1,368 s to build at ``-O1`` (9.6 GB),
       0.4 s to run
   * - top_reset_first_access, top_reset_traffic, top_qchannel_reset
     - pass
     - 1 to 3 s each

Every other top-level test was also run once on this netlist with ``make
gl-smoke GL_TESTS=<test>``. 30 of the 68 pass, among them perf_hard at 0.985
symbols per cycle, the same figure as on the RTL of that time.
top_short_codes missed its rate at 0.962 symbols per cycle, as it did on
the RTL of that time. 32 tests of the soft path match every status
record and buffer with the model but fail, because the check of the soft
passes on the link needs the link monitor. perf_soft, perf_resume and the
three race tests fail on their latency and race commands. No macro model
reported a same-edge conflict in any of the 68 runs.

Unit tests on layout netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gl-layout PNR_TOP=<unit>`` runs the unit's own testbench on the final
netlist of its layout in place of the unit's RTL module, outside CI. Add
``SIZE=reduced`` for a reduced layout. The netlist is
``results/ihp-sg13g2/<unit>/base/6_final.v`` in the work folder of ``make
pnr``, which is looked for under ``$(PNR_BUILD)/pnr``. ``PNR_BUILD`` is
``build`` unless you set it, for example to the ``build`` folder of the tree
that ran the layouts. The testbench is the one in ``dv/unit`` named after the
unit without its ``bth_`` prefix, and ``GL_LAYOUT_UNIT`` names another. The
run is a zero-delay functional simulation, so the hold delay cells and
clock-tree buffers act as plain buffers and no timing is checked.

The netlist is prepared in these steps, which write to
``build/gl-layout/<unit>``:

#. ``dv/gl/gl_layout.py`` removes the physical-only cells (the fill, decap,
   antenna and tap cells of IHP SG13G2), the power ports and every power pin
   connection, and prints how many of each it removed. These cells have no
   logic function, so they are removed rather than modelled. The flow already
   writes ``6_final.v`` without them and without power, so the step matters
   only for a netlist written with them, for example with ``write_verilog
   -include_pwr_gnd``. Such a netlist of the bth_regs layout, with 49,020
   fill and antenna cells and 20,424 power pin connections, came out the
   same as ``6_final.v``.
#. The script renames the netlist's module to ``<unit>_gates`` and writes a
   wrapper with the name, package imports and parameters of the RTL module
   and the port widths of the netlist. A testbench that sets a parameter to
   another value than the layout was built with stops at time 0, and a port
   of another width fails the build.
#. Yosys replaces every cell by its Liberty function and flattens the
   netlist with ``dv/gl/gl_flatten.tcl``, as for ``make gl-smoke``. The SRAM
   macros run the models of ``dv/gl``, and the clock gates run the cell
   library's own model.
#. Verilator builds the unit testbench against the wrapper, the flattened
   netlist and the unit's RTL list without the file of the laid-out module,
   with ``BTH_GATE_LEVEL`` defined. The file is also left out of every RTL
   list that the testbench list names, as tb_ctxres names the list of
   bth_ctx. The unit's vectors, the build options and the seed are those of
   ``make test-<unit>``, so every flop starts from a random state.

The target fails when the netlist, the testbench, the cell models, the
Liberty view or an SRAM model is missing, when the layout is older than its
RTL, when Yosys cannot flatten the netlist, when the build fails, and when
the log has no PASS line or has an error.
The age of a layout is the time its synthesis read the RTL, which is the file
time of ``1_1_yosys_canonicalize.rtlil`` beside the netlist. Its RTL is every
file named in the source attributes of that file, together with the packages
of the unit test's file lists. A file counts as changed at the last commit
that changed it on the first-parent line of your branch, or at its file time
when it has changes that are not committed. File times alone would refuse
every layout made before a checkout, because a checkout gives every file the
time of the checkout.

Some testbench assumptions do not hold on a netlist. tb_ctx drives three
readers by default, whereas the bth_ctx layout has the one reader of
``WS_READERS``, so the target builds tb_ctx with ``-GREADERS=1``
(``GL_LAYOUT_BUILD_ARGS``). The three same-cycle context covers of tb_ctx
look into ``u_table`` of the RTL, so ``BTH_GATE_LEVEL`` leaves them out.
tb_ctxres, which you name with ``GL_LAYOUT_UNIT=ctxres`` for the
bth_ctx_resume layout, raises its commit aborts in the cycle that
bth_ctx_resume commits a RESUME to its hard request or its pass, which only
the RTL shows. With ``BTH_GATE_LEVEL`` it raises them when the hard request
or the pass becomes valid at the outputs, one cycle later, and it neither
counts nor requires cycles in which a sort record and a resume request both
wait. The soft queue check inside tb_sort has its own instance of
bth_sort_queue, which stays RTL in a run on the bth_sort layout. Set
``JOBS=2`` on a shared machine to hold the Verilator build to two threads.

The RTL of bth_regs and bth_ctx is unchanged from the synthesis of their
passing layouts up to commit 47ef637, on which their runs below were taken.
The bth_cmdq row is the run of seed 1 on the layout of commit 96b1bad, whose
queue unit no longer counts the posted descriptors of a queue in ERROR as
work. The RTL of bth_enc, bth_syn, bth_sort and bth_ctx_resume is unchanged
up to commit afb7f9e, on which their runs were taken. Each run but the new
one of bth_cmdq passed at seed 1 and again at seeds 2 to 5 with ``make
gl-layout-run SEED=<seed>``. The times were taken with two
build threads on a machine shared with two layout runs, and the run time is the
wall time that Verilator reports. The work folders of these layouts were lost
when the machine that held them was shut down. The bth_ctx_resume row is that
of an earlier layout (Sign-off document, section Earlier runs), and the layout
of commit 0781ce8 in the Sign-off layout table has not been run with
``make gl-layout`` yet. The layouts of bth_enc, bth_syn and bth_sort were run
again on commit f5dfafc, whose RTL of these units is the same, with the same
figures, and ``make gl-layout`` on their new netlists passed at seed 1 with the
same counts as in the table. Their work folders were later lost as well, as
were those of every layout run before the runs on commit bc6f95d. The
final netlist holds no antenna diodes, so its cell count is lower than the one
that ``make pnr-report`` gives for the same layout.

The unit tests of bth_hdd and bth_newt run at both sizes. At ``SIZE=reduced``
the vector generator is called with ``--size reduced`` and reads the check
symbol count and the stream slots of that build from the package, which are
16 and 4 against 32 and 8 at full size. The directed cases that depend on
d-1 follow it, such as the correction radius, the sweep lengths around
n = 2(d-1) + 1 and the RESUME budget case of tb_newt. Every vector file
begins with the size it was written for, and the testbench stops when that
differs from its own build. ``make test-hdd`` and ``make test-newt`` pass at
both sizes at seed 1 on the RTL, and the reduced runs print 16 check symbols
and 4 stream slots as they start.

tb_hdd cannot see the state of ``u_out`` or the RESUME record that passes
between the units of bth_hdd on a netlist. With ``BTH_GATE_LEVEL`` it leaves
out the record check and the record timing and says so in its summary. It
also takes back the slot of a failed RESUME once the output stage reads
another slot or bth_hdd is idle, rather than when the drain state ends.
tb_hdd built by hand with ``BTH_GATE_LEVEL`` against the RTL of bth_hdd
passed at both sizes at seeds 1 to 3, but the command and the commit of
those runs were not recorded. tb_newt reads only the ports of bth_newt.
Neither testbench has yet been run on the netlist of a reduced layout, so
the reduced layouts of bth_hdd and bth_newt remain untested. The layouts of
bth_clock_gate, bth_gmd_ctrl, bth_dma_unpack, bth_sel_summary,
bth_sel_choose, bth_sort_queue and bth_gmd_script, and the reduced layouts
of bth_gmd_body_step, bth_gmd_tail, bth_sel_score, bth_sel_choose and
bth_sel_fix, have not been run either, because none of these modules has a
unit testbench of its own. The work folders of all but the last three were
also lost, and the unit tests of bth_gmd and bth_sel, which contain the
reduced modules, run at full size only. For the same reason the reduced
layouts of bth_gmd_bank, bth_gmd_body and bth_sel, whose work folders are
kept, have not been run with ``make gl-layout``.

.. list-table::
   :header-rows: 1
   :widths: 14 30 30 26

   * - Layout
     - Netlist
     - Run
     - Time
   * - bth_regs
     - 10,212 cells, 1,076 flops, 1,163 hold delay cells
     - tb_regs passes with 456,792 checks at seed 1 (451,406 to 456,518 at
       seeds 2 to 5)
     - 1 s to flatten, 61 to 68 s to build, 0.15 s to run
   * - bth_cmdq
     - 35,551 cells, 4,838 flops, 6,033 hold delay cells
     - tb_cmdq passes with 279,087 checks at seed 1, the same count as on
       the earlier layout at every seed, because its traffic comes from
       fixed seeds and the seed only sets the initial state
     - 9 s to flatten, 68 s to build, 1.1 s to run
   * - bth_ctx
     - 22,630 cells, 2,724 flops, 3,607 hold delay cells, 3 SRAM macros
     - tb_ctx with one reader passes, with 3,241 rows and 8,951 claim
       responses checked at seed 1
     - 3 s to flatten, 39 to 43 s to build, 1.6 s to run
   * - bth_enc
     - 10,667 cells, 638 flops, 674 hold delay cells
     - tb_enc passes with 67,243 symbols and 152 generator cache hits or
       misses checked at seed 1 (67,242 to 67,245 symbols at seeds 2 to 5)
     - 1 s to flatten, 13 to 14 s to build, 1.2 s to run
   * - bth_syn
     - 15,096 cells, 1,610 flops, 1,581 hold delay cells
     - tb_syn passes with 49,340 writes, 287 records and 363 RESUME requests
       checked at seed 1 (42,725 to 51,341 writes at seeds 2 to 5)
     - 1 s to flatten, 14 to 15 s to build, 0.4 s to run
   * - bth_sort
     - 14,937 cells, 1,124 flops, 1,493 hold delay cells
     - tb_sort passes with 483 tails and 8,296 places checked at seed 1
       (8,262 to 8,296 at seeds 2 to 5), with cycle counts equal to the RTL's
     - 2 s to flatten, 21 s to build, 0.3 s to run
   * - bth_ctx_resume
     - 38,378 cells, 3,862 flops, 5,567 hold delay cells, 1 SRAM macro
     - tb_ctxres passes with 210 resume requests, 133 hard requests, 394
       sort records and 51 outcome beats checked at every seed, with its
       commit aborts raised at the outputs
     - 4 s to flatten, 32 s to build, 0.2 s to run
   * - bth_hdd, reduced
     - 48,107 cells, 3,487 flops, 4,077 hold delay cells
     - not run since tb_hdd was made to run at the reduced size and on a
       netlist
     - 7 s to flatten
   * - bth_newt, reduced
     - 29,126 cells, 1,335 flops, 2,776 hold delay cells, 2 SRAM macros
     - not run since tb_newt was made to run at the reduced size
     - 3 s to flatten

To show that these runs can fail, one net of a copy of each netlist was tied
to a constant, and each test failed on it:

.. list-table::
   :header-rows: 1
   :widths: 14 36 50

   * - Layout
     - Fault
     - First failure
   * - bth_regs
     - ``o_prdata[5]`` at 0
     - the read of 0x000 returns 0x42544811 where 0x42544831 is expected
       (cycle 18)
   * - bth_cmdq
     - ``o_job[9]`` at 1
     - the first job's addresses differ from its descriptor's (cycle 23)
   * - bth_ctx
     - address bit 0 of the first word-store macro at 0
     - reader 0 lane 0 reads 0xBF where 0xF3 is expected (cycle 269)
   * - bth_enc
     - ``o_out[3]`` at 1
     - symbol 0 of the first job is 0x8A where 0x82 is expected (cycle 43)
   * - bth_syn
     - ``o_wr[0]`` at 0
     - the first write carries symbol 0xC2 where 0xC3 is expected (cycle 12)
   * - bth_sort
     - ``o_tail[0]`` at 0
     - tail place 0 of the first directed word is position 222 where 223 is
       expected (cycle 121)
   * - bth_ctx_resume
     - ``o_tail[0]`` at 1
     - the tail of the first sort record ends in 0x0B where 0x0A is expected
       (cycle 166)

Layouts with blocks
^^^^^^^^^^^^^^^^^^^

The netlist of a parent laid out with blocks (bth_dma, bth_sel and bth_gmd)
holds each block as one cell named after the child module. For
such a parent, ``make gl-layout`` also takes the final netlist of each
child's own layout and uses it as the body of the child's cell. The children
are those of ``PNR_BLOCKS_<parent>`` in the Makefile, together with their own
blocks. Each child netlist is read
from the work folder that the parent's layout took the child's abstract
from, which is ``$(PNR_BUILD)/pnr/<child>``, or ``<child>-reduced`` for a
child of ``REDUCED_UNITS`` at ``SIZE=reduced``.

Each child netlist must pass the same age check as the parent's, against the
RTL that the child's own synthesis read. A missing child netlist fails the
check and names the layout to run. The script then strips every module of
every netlist as in the first step, keeps each child's module under its own
name, and writes all of them into the one file that Yosys flattens. It stops
when:

* a module name is defined in two netlists, or a module is named
  ``<unit>_gates``
* a cell is neither an IHP SG13G2 cell nor an SRAM macro nor a module of
  one of the netlists
* a block of the parent has no instance
* an instance of a block connects a port that the child's netlist does not
  have, or leaves an input of the child open

The flattening fails when Yosys has to resize a port of an instance, because
the width of a block port then differs between the parent's connection and
the child's netlist. Instances of a child module with other parameters are
not blocks. They are part of the parent's own module in the netlists that
the flow writes now, which hold one module each, and a netlist with further
modules passes only when none of their names is taken.

Before the full bth_dma layout with its blocks had finished, the target was
run on a stand-in for its netlist. The stand-in is the placed netlist of an
earlier bth_dma layout that stopped in global routing, written from
``3_place.odb`` with ``write_verilog``, together with the synthesis record
of that layout for the age check. It has neither the clock tree nor the hold
delay cells of a final netlist. Its blocks are the passing layouts of
bth_dma_rd, bth_dma_bytebuf and bth_dma_pack. The run was taken on the RTL of
commit b0dfd64 with ``make gl-layout PNR_TOP=bth_dma``, and again at seeds 2
to 5 with ``make gl-layout-run``. tb_dma reads no signal inside bth_dma, so
it runs unchanged.

The full layout of commit f5dfafc then passed, and ``make gl-layout
PNR_TOP=bth_dma`` on its final netlist, with the final netlists of the
children's layouts of the same commit as the bodies of its five blocks,
passed at seed 1. The other seeds were not run on it.

.. list-table::
   :header-rows: 1
   :widths: 14 30 30 26

   * - Layout
     - Netlist
     - Run
     - Time
   * - bth_dma, final layout
     - 27,711 cells, 3,019 flops and 5,373 hold delay cells in bth_dma,
       with the final netlists of bth_dma_rd, bth_dma_bytebuf and three
       bth_dma_pack as blocks
     - tb_dma passes with 1,730 jobs and 250,470 symbols checked at seed 1
     - 28 s to flatten, 16 s to run, 3 min 23 s for the whole target
   * - bth_dma, placed stand-in
     - 21,831 cells and 3,019 flops in bth_dma, with 11,164 cells in
       bth_dma_rd, 6,637 in bth_dma_bytebuf and 11,778 in each of three
       bth_dma_pack, and 11,732 flops in all
     - tb_dma passes with 1,730 jobs and 250,470 symbols checked at seeds 1
       and 3, and 1,720 jobs and 249,552 symbols at seeds 2, 4 and 5
     - 10 s to flatten, 78 s to build, 7 s to run

With ``o_beat_data[5]`` tied to 0 in a copy of the bth_dma_pack netlist,
which puts the fault in all three packers, tb_dma failed. Byte 18 of job 450
was 0x40 where 0x60 is expected (cycle 74,186), in the first phase that
writes data. A missing bth_dma_bytebuf netlist, a copy of the bytebuf netlist
that also defines bth_dma_pack, and a change to the RTL of bth_dma_rd after
its synthesis each stopped the target before Verilator ran.


Proofs
------

``make formal`` runs every ``formal/*.sby`` job in SymbiYosys on a small
size of its unit and fails unless every task of the job ends in PASS. The
jobs with a cover task also prove that the situations named in their
property file are reachable. The order checker of cmdq_order is also bound
as concurrent assertions into the cmdq unit test. The properties of
ctx_owner, qch_handshake and gmd_bound are written again as concurrent
assertions at the end of bth_ctx_table, bth_regs_qch and bth_gmd_ctrl, so
every Verilator test that contains those modules runs them. The products and
inverses of gf_field are also checked for every operand pair by
``make test-gf``.

.. list-table::
   :header-rows: 1
   :widths: 16 24 38 22

   * - Job
     - Design and size
     - Property
     - Engine and mode
   * - cmdq_order
     - bth_cmdq with its fetch, check, hold, tag and status units, 2
       queues, rings of 4, 4 tags, at most 3 tags a queue
     - Descriptors are fetched in ring order, each status record is
       written once in ring order, none is lost in a drain, ``CONS`` moves
       after the write response, tags stay unique and within the queue
       limit, and every valid holds its payload until ready. A claim set
       aside holds a used, unissued tag of its own queue, and a claim once
       offered stays offered until it is taken. The cover task reaches a
       queue 0 job issued while a queue 1 claim is set aside.
     - smtbmc yices, prove at depth 4, cover at depth 32
   * - ctx_owner
     - bth_ctx_table and bth_cmdq_hold, 4 contexts
     - A context is in exactly one state, is granted only from free or to
       its parking queue, keeps its owner queue while owned, is parked or
       freed only by its owner's tag, and a held claim waits exactly while
       its owner's status write is unanswered. The copy of the hold in
       bth_cmdq_hold, fed with the table's grants, status write starts and
       tag frees, holds a context exactly when the table does.
     - abc pdr, unbounded prove, cover at depth 12 with smtbmc yices
   * - qch_handshake
     - bth_regs_qch with bth_sync
     - Run state after reset, the legal order of ``o_qacceptn`` and
       ``o_qdeny``, accept only of a quiescent core, the core clock
       stopped only while accepted, every request answered within 8
       cycles, and ``o_qactive`` following core work and APB accesses
     - abc pdr, unbounded prove, cover at depth 16 with smtbmc yices
   * - gmd_bound
     - bth_gmd_ctrl, d-1 = 4 on 4 lanes
     - A soft pass ends within 2(d-1) = 8 steps and, with the output never
       stalled, within 11 cycles (``CYCLE_BOUND``), and its attempts close
       once each, in order
     - abc pdr, unbounded prove, cover at depth 16 with smtbmc yices
   * - gf_field
     - bth_gf_mul and bth_gf_inv, no state
     - Product and inverse equal the log and antilog tables for every
       operand, and every nonzero operand times its inverse is 1
     - smtbmc bitwuzla, prove at depth 1
   * - soft_queue
     - bth_sort_queue with its payload RAM, two engines, reduced size
     - An engine takes only a word that was pushed and not yet taken, a
       pinned word only on its own engine, and no two engines take one
       word. Every waiting word is in exactly one place, the array or one
       head register, and a head register holds a pinned word only of its
       own engine. The cover task reaches a take of a pinned word on each
       engine and of an unpinned word on engine 1, takes by both engines
       in one cycle, and a give-way and a stranded word on each engine.
     - abc pdr, unbounded prove, cover at depth 16 with smtbmc yices


Cover points
------------

Each cover point must be hit by at least one test in ``make coverage``. A
point is a ``cover property`` labelled with its name, in the top-level
testbench or in the unit testbench that drives its event, or in both.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Cover point
     - Event
   * - cov_hard_early_exit_erased
     - Zero syndrome with threshold erasures
   * - cov_hard_fail_s_eq_check
     - s = d-1 with a nonzero syndrome
   * - cov_hard_fail_bm_length
     - Root count equal to degree but not to L
   * - cov_hard_zero_value_erased
     - Zero error value at an erased position
   * - cov_hard_all_held
     - Every check symbol held back
   * - cov_ext_error
     - Extension symbol corrected
   * - cov_ext_erased
     - Extension symbol erased by the threshold
   * - cov_ext_held
     - Extension symbol held back
   * - cov_soft_d1_accept
     - d-1 attempt accepted under the limit
   * - cov_soft_d1_reject
     - d-1 attempt rejected by the limit
   * - cov_soft_gd_tie
     - Two accepted candidates with equal distance
   * - cov_soft_retry
     - Best candidate fails its syndrome check and the next is taken
   * - cov_soft_zero_disc_run
     - 8 or more zero-discrepancy steps in a row
   * - cov_soft_odd_attempt
     - Odd erasure count accepted
   * - cov_rel_tie_tail
     - Equal reliabilities on both sides of the tail boundary
   * - cov_tags_queue_max
     - One queue holding 13 tags
   * - cov_tags_all
     - All 16 tags in use
   * - cov_prefetch_full
     - Two descriptors prefetched on one queue
   * - cov_reads_max
     - 8 reads outstanding
   * - cov_burst_4k_split
     - Burst split at a 4 KB boundary
   * - cov_ws_full_stall
     - Input stalled by a full word store
   * - cov_abort_in_soft
     - Abort reaching a job in the soft engine
   * - cov_abort_complete_same_cycle
     - Abort in the cycle a job completes
   * - cov_status_err_drain
     - Queue in ERROR with jobs draining
   * - cov_status_err_during_abort
     - Status write error while ABORTING
   * - cov_claim_held
     - Claim set aside in ``bth_cmdq`` behind the status write of its context's owner
   * - cov_resume_expiry_same_cycle
     - RESUME and expiry of one context in one cycle
   * - cov_resume_release_same_cycle
     - RESUME and release of one context in one cycle
   * - cov_release_expiry_same_cycle
     - Release and expiry of one context in one cycle
   * - cov_w1c_set_same_cycle
     - W1C of a bit in the cycle it is set
   * - cov_profile_write_at_copy
     - Profile write in the cycle a job copies it
   * - cov_prod_write_during_fetch
     - ``PROD`` write while a descriptor read is outstanding
   * - cov_queues_complete_same_cycle
     - Two queues completing in one cycle
   * - cov_qch_accept
     - Quiescence accepted
   * - cov_qch_deny
     - Quiescence denied
   * - cov_qch_wake
     - ``o_qactive`` raised while stopped
   * - cov_reset_soft_pass
     - Reset during a soft pass
   * - cov_apb_after_reset
     - APB access in the first cycle after reset


Coverage and mutants
--------------------

``make coverage`` must reach 90% of the RTL's lines and branches and hit
every cover point above, and every exclusion carries a reason.

Every unit testbench and every top-level test is built with Verilator's
``--coverage-line`` and ``--coverage-user``, and ``dv/coverage.vlt`` turns
line coverage off for the testbench, so only the RTL is measured. Each test
writes its coverage file into its own build folder. The report merges them
with verilator_coverage and adds up each point over the instances of its
source line. A line is hit when any point that spans it is hit. The branches
are both arms of every ``if`` and every ``?:`` that Verilator instruments,
and every case item. You get the figures per unit (the folder under
``rtl``) and in total, and ``build/coverage/missed.txt`` lists every missed
line and branch.

The target fails when either total is below 90%, when a test left no
coverage file or an unreadable one, or when a cover point of the table
above is missing or has a count of zero. Exclusions are listed in
``dv/coverage_waivers.tsv``, one a line, as a file pattern, a match and the
reason, separated by tabs. The match is ``ifndef SYNTHESIS``, which takes
the lines from that directive to its ``else`` or ``endif``, ``function``
and a name, which takes that function, or a regular expression that is
matched against each source line. The report
prints how many measured lines each exclusion takes, and an exclusion that
takes none fails the target, so that a stale row is noticed.

The cover points read the DUT through hierarchical references. Those of
the top-level tests are in ``dv/tb/tb_cover.sv``, which is bound into
tb_top. The three same-cycle context events and cov_soft_retry are covered
in tb_ctx and tb_sel as well. The directed steps of tb_ctx put a RESUME, a
release and an expiry of one context into one cycle. The syndrome check of
the soft path fails only on a fault, so no top-level test hits
cov_soft_retry, and the spoiled lane values of tb_sel are what make the
best candidate fail it. The report adds up the hits of every ``cover
property`` of one name in any testbench under ``dv`` and prints, for each
point, its count and the testbench files that hit it. A ``cover property``
whose name is not in the table also fails the target.

Note that cov_reset_soft_pass is also hit by the power-on reset of every
top-level test, because the random initial state can leave bth_gmd outside
``ST_IDLE`` while ``i_rst_n`` is low. Its count therefore does not show that
top_reset_soft_pass resets the block in mid pass.

In CI the test stage runs ``make test COVERAGE=1``, so every test is built
once, with coverage, and leaves its data behind. The coverage stage then
only merges and checks the data, which takes seconds, whereas a second run
of every test with coverage builds would about double the test stage.
``make coverage`` on its own first runs every test with coverage builds
when no such run has started since the last change to a source.

``make mutants`` applies 50 one-line faults, each against the test named for
it in the mutant table, and a surviving mutant gets a new test or a proof of
equivalence. The table holds 25 control rows and 25 datapath rows. The first
30 rows were drawn across the units. Six more were drawn later with seed 2
for the RTL files added since then, and each runs against the unit testbench
that instantiates its file. The rows of ``bth_ctx_resume`` and
``bth_ctx_resume_build`` therefore run against tb_ctxres, because tb_ctx
does not instantiate them. The row of ``bth_ws_reader`` runs against tb_hdd,
which drives both the buffered reader of ``bth_hdd_out`` and the unbuffered
one of ``bth_hdd_resume``.

Those 36 rows held 23 control rows and 13 datapath rows, because the draw
gave the odd row of a unit to control. Rows M037 to M046 were therefore drawn
with seed 3 from datapath lines only, two each from the four units with the
most datapath lines (``bth_sel``, ``bth_hdd``, ``bth_gmd`` and ``bth_dma``)
and one each from ``bth_newt`` and ``bth_sort``, which brought the table to 23
rows of each kind. The draws ran in that order, one per unit:

.. code-block:: sh

   python3 scripts/mutants_draw.py --unit sel --count 2 --kind datapath --seed 3 --limit 46
   python3 scripts/mutants_draw.py --unit hdd --count 2 --kind datapath --seed 3 --limit 46
   python3 scripts/mutants_draw.py --unit gmd --count 2 --kind datapath --seed 3 --limit 46
   python3 scripts/mutants_draw.py --unit dma --count 2 --kind datapath --seed 3 --limit 46
   python3 scripts/mutants_draw.py --unit newt --count 1 --kind datapath --seed 3 --limit 46
   python3 scripts/mutants_draw.py --unit sort --count 1 --kind datapath --seed 3 --limit 46

Row M046 (``older_r`` of ``bth_sort_queue`` reset to ones) has left the
table, because the soft queue no longer has that line, and its eqy proof and
waiver row were removed with it. Rows M047 to M051 were then drawn with seed
4 from the files that the resume and soft queue changes rewrote, half of
each kind: two rows from ``bth_ctx_resume_build``, two from
``bth_sort_queue`` and one from ``bth_hdd_bm``, whose odd row went to
datapath, the kind the table then held fewer of. The sort and hdd rows were
drawn on another branch than the ctx rows, as M046 to M048, and were
numbered M049 to M051 when the branches were merged. The table of each
branch held 48 rows after its draws, the limit given to each draw.

.. code-block:: sh

   python3 scripts/mutants_draw.py --unit ctx --count 2 --seed 4 --files rtl/ctx/bth_ctx_resume_build.sv --limit 48
   python3 scripts/mutants_draw.py --unit sort --count 2 --seed 4 --files rtl/sort/bth_sort_queue.sv --limit 48
   python3 scripts/mutants_draw.py --unit hdd --count 1 --seed 4 --files rtl/hdd/bth_hdd_bm.sv --limit 48

The same changes moved the lines of M004 and M005 in ``bth_cmdq_check``, M018,
M019, M039 and M040 in ``bth_hdd_chien`` and M035 in ``bth_sort_queue``, and
these rows follow their lines.

You can limit a draw to the lines of a change. ``--since REV`` keeps the
lines that ``git diff -U0 REV`` marks as added or changed in the RTL files,
and ``--lines FILE:FIRST-LAST``, which can be repeated, keeps the lines
named. When both are given, a line that either keeps can be drawn. The diff
is taken against the working tree, from which the lines are read, so REV
must be one revision and not a range, and an untracked file has no marked
lines. For example, the rows of a branch's own changes to the soft queue
are drawn with:

.. code-block:: sh

   python3 scripts/mutants_draw.py --unit sort --count 2 --seed 5 --since main --limit 52

.. list-table::
   :header-rows: 1
   :widths: 8 22 26 12 32

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - M031
     - ``bth_ctx_resume.sv`` 166
     - ``tail_valid_r`` set by reset
     - unit/ctxres
     - killed, a sort record where none was expected
   * - M032
     - ``bth_ctx_resume.sv`` 189
     - ``resume_r.arrived`` set for a sort word
     - unit/ctxres
     - killed, arrived lanes set on a sort record
   * - M033
     - ``bth_hdd_resume.sv`` 207
     - ``if (pick)`` inverted
     - unit/hdd
     - killed, erasure locator of a held RESUME wrong
   * - M034
     - ``bth_hdd_resume.sv`` 182
     - ``rsp_row_r`` stepped by 2
     - unit/hdd
     - killed, erasure count of a RESUME record wrong
   * - M035
     - ``bth_sort_queue.sv`` 317
     - ``head_valid_r`` never set
     - unit/sort
     - killed, the soft queue offers no word
   * - M036
     - ``bth_ws_reader.sv`` 81
     - ``last_r`` held at its old value
     - unit/hdd
     - killed, a slot freed with a read outstanding
   * - M037
     - ``bth_sel_score.sv`` 104
     - ``tail_slice_r`` set to ones when idle
     - unit/sel
     - killed, the testbench watchdog saw no progress for 20,000 cycles
   * - M038
     - ``bth_sel.sv`` 420
     - ``may_park`` with ``||`` for ``&&``
     - unit/sel
     - killed, assertion a_parked_only_if_held
   * - M039
     - ``bth_hdd_chien.sv`` 321
     - ``roots_r`` counts down
     - unit/hdd
     - killed, decode failure reported for correctable words
   * - M040
     - ``bth_hdd_chien.sv`` 309
     - fix index counts down
     - unit/hdd
     - killed, assertion a_list_fits
   * - M041
     - ``bth_gmd_ctrl.sv`` 140
     - ``running_r`` not cleared at the end of a pass
     - unit/gmd
     - killed, assertion a_cp_in_table
   * - M042
     - ``bth_gmd_ctrl.sv`` 192
     - ``high_point_r`` stepped by 2
     - unit/gmd
     - killed, assertion a_behind_clear
   * - M043
     - ``bth_dma_rd.sv`` 195
     - punctured symbols added to the job length
     - unit/dma
     - killed, last flag missing on the final symbol
   * - M044
     - ``bth_dma_wr.sv`` 432
     - write error detail set to ones
     - unit/dma
     - killed, outcome detail 0xff where the testbench expects 0
   * - M045
     - ``bth_newt.sv`` 392
     - quotient ternary arms swapped
     - unit/newt
     - killed, sigma lanes of a RESUME case wrong
   * - M047
     - ``bth_ctx_resume_build.sv`` 346
     - ``load_rsp_r`` held at its old value
     - unit/ctxres
     - killed
   * - M048
     - ``bth_ctx_resume_build.sv`` 509
     - ``group_r`` set to ones where it is cleared
     - unit/ctxres
     - killed
   * - M049
     - ``bth_sort_queue.sv`` 268
     - the moved entry's valid bit kept when it moves to a head register
     - unit/sort
     - killed
   * - M051
     - ``bth_hdd_bm.sv`` 245
     - evaluator coefficient ``omega_r`` never written
     - unit/hdd
     - killed
   * - M052
     - ``bth_sort_queue.sv`` 77
     - age test of the entry choice inverted for a later slot
     - unit/sort
     - killed
   * - M053
     - ``bth_sort_queue.sv`` 57
     - no queue of the entry choice marked as waiting
     - unit/sort
     - killed
   * - M054
     - ``bth_hdd.sv`` 109
     - reset test of the verdict queues inverted
     - unit/hdd
     - killed
   * - M055
     - ``bth_hdd.sv`` 238
     - an engine's verdict queue counted as empty only when full
     - unit/hdd
     - killed
   * - M056
     - ``bth_ctx_store.sv`` 228
     - round robin moved on every grant except those of the engines' readers
     - unit/ctx
     - killed
   * - M057
     - ``bth_ctx_store.sv`` 200
     - engines' readers taken from the priority set instead of the rest
     - unit/ctx
     - killed
   * - M058
     - ``bth_soft_pass.sv`` 39
     - outcome beat of bth_ctx_resume and bth_sel's slot free joined into
       one AND term of the engine's gate enable
     - top/top_soft_random
     - survived, waived
   * - M059
     - ``bth_soft_pass.sv`` 70
     - pass count kept through reset
     - top/top_soft_random
     - killed
   * - M060
     - ``bth_cmdq_status.sv`` 441
     - posted descriptors counted as work only for a queue in ERROR
     - top/top_qchannel_error_queue
     - killed
   * - M061
     - ``bth_sel.sv`` 238
     - tail ready only when the drain sink and the scoring unit are both
       ready
     - top/top_abort_sel_next
     - killed

The results of M031 to M036 are those of one ``make mutants MUTANT_JOBS=2``
run of the table when it held 36 rows, held to two of the eight cores while
other jobs loaded the machine. It passed in 1,366 s with 34 rows killed, and
M010 and M011 survived and were proved equivalent by eqy.

Rows M037 to M046 were run on their own with the arguments of ``make
mutants``, ``--jobs 2`` and ``--ids M037 ... M046``, under ``taskset -c 6,7``.
The first run failed in 528 s with nine rows killed and M046 surviving,
because an order row of the soft queue of that time was read only while its
entry was valid. An eqy proof showed M046 equivalent, and the second run,
with that proof, passed in 527 s with the same nine rows killed, each within
5 s of run time. The mutants stage of a clean ``.ci/run`` of commit 82c8f50
then ran the whole table of 46 rows in 388 s, with 43 rows killed and M010,
M011 and M046 proved equivalent by eqy. The results of M031 to M045 above
come from those runs, on the RTL of commit 82c8f50 or earlier.

Rows M047 to M051 were run in unit runs of their rows, with
``scripts/mutants_run.py --ids``, on the branches where they were drawn.
M047 and M048 were killed by unit/ctxres, M049 and M050 by unit/sort and
M051 by unit/hdd. The clean ``.ci/run`` of commit 0017e0b then ran the whole
table of 50 rows in 296 s, with 48 rows killed and M010 and M011 proved
equivalent by eqy.

The soft queue's rewrite for more than one engine removed the line of M050
(``bypass_r`` held at its old value), so that row has left the table, and
M035 and M049 follow their lines into the new queue. Rows M052 and M053 were
then drawn with seed 5 from the rewritten file:

.. code-block:: sh

   python3 scripts/mutants_draw.py --unit sort --count 2 --seed 5 --since main --limit 52 --files rtl/sort/bth_sort_queue.sv

A run of M035, M049, M052 and M053 with ``scripts/mutants_run.py --ids``,
``--jobs 2`` and ``--opt=-O0`` passed in 69 s, and unit/sort killed all four.

Rows M054 to M059 were drawn with seed 31 from the lines that the engine
work changed in ``bth_hdd``, ``bth_ctx_store`` and ``bth_soft``:

.. code-block:: sh

   python3 scripts/mutants_draw.py --unit hdd --count 2 --since e09bd8a --files rtl/hdd/bth_hdd.sv --seed 31 --limit 57
   python3 scripts/mutants_draw.py --unit ctx --count 2 --since e09bd8a --files rtl/ctx/bth_ctx_store.sv --seed 31 --limit 57
   python3 scripts/mutants_draw.py --unit top --count 2 --since e09bd8a --files rtl/top/bth_soft.sv --test top/top_soft_random --seed 31 --limit 57

A run of M052 to M059 with ``scripts/mutants_run.py --ids`` and ``--jobs 6``
killed seven rows in 136 s. M058 survived. The gate enable of an engine
takes the busy outputs of its units, and ``bth_ctx_resume`` counts its
outcome register and ``bth_sel`` its slot free in their busy, so the two
terms that the mutant joins are also held by the busy terms and no run can
see the change. The terms stay in the gate because the second engine's plan
keeps every term of the single soft gate. M058 is waived by reason in
``dv/mutants/waivers.tsv`` and has no eqy proof, because a proof would have to
take in every unit of the engine. The draw script's bth_regs draw was not
added, because the only changed lines it offered were the elaboration check
of the engine count.

When the gate enable and the pass count moved from bth_soft into the leaf
bth_soft_pass, M058 and M059 followed their lines into the new file, with
the signals renamed to the leaf's ports. A run of the two rows with
``scripts/mutants_run.py --ids``, ``--jobs 2`` and ``--opt=-O0`` passed in
211 s, with M059 killed and M058 surviving under its waiver.

Rows M060 and M061 were drawn from the lines that the mends of the queue
unit's busy and of the selection's drain changed, each against the top-level
test written for its mend:

.. code-block:: sh

   python3 scripts/mutants_draw.py --unit cmdq --count 1 --since 85b9348 --test top/top_qchannel_error_queue --limit 58
   python3 scripts/mutants_draw.py --unit sel --count 1 --since 85b9348 --test top/top_abort_sel_next --limit 59

A run of the two rows with ``scripts/mutants_run.py --ids``, ``--jobs 2`` and
``--opt=-O0`` passed in 87 s, and each test killed its row. M061 stops every
tail beat into bth_sel, so it does not test the gate of the drain itself.
The mend's own test shows that gate, because it fails on the design before
the mend.


Running the tests
-----------------

``.ci/run`` is the test command. It checks the tools, creates a Python virtual
environment in ``build/venv`` with pinned galois, reedsolo and NumPy and
their dependencies, and then runs each stage as its own make target:

.. code-block:: sh

   make lint test elab formal mutants coverage

Lint, test, elab, formal and mutants start together once the environment is
ready. Coverage starts when the test stage has ended, because it only merges
the coverage data that the test stage leaves. Each stage writes its output to
``build/ci/<stage>.log``, and the run prints that log when the stage ends.
The summary gives the time of the environment and, for each stage, its start,
its own time and its result, followed by the total. The stages overlap, so
their times add up to more than the total. A missing tool fails the run
before any stage starts.

The test stage runs as ``make test COVERAGE=1``. ``make test`` shares
``TEST_JOBS`` cores (by default ``nproc``) between its jobs and starts the
next job whenever a core is free, with the longest jobs first. A job that
builds a Verilator model counts as two cores, and every model is compiled at
``-O1`` (``SIM_OPT``) rather than Verilator's default ``-Os``. The jobs start
in this order:

#. the build of the top-level testbench that every top-level test shares,
#. ``make perf-toggle`` at seed 1 in a build of its own,
#. the parts of ``make test-models``, each as ``make models-<part>``, with the
   scenario check (``test_scenarios``) first, then the algorithm model and
   then the other model tests,
#. the unit tests named in ``TEST_FIRST`` (by default hdd, regs, sel and
   gmd),
#. the other unit tests, then the top-level tests.

Every ``dv/model/test_*.py`` file is a part of its own. One of them,
``test_engines``, checks ``dv/model/engines.py``, a cycle model of the soft
queue's choice, the head registers and the output arbiter for one or more
soft engines. You give each word its queue, arrival cycle, context, pass
length and data beats, and the model returns the engine that takes it, the
cycles of its take and its outcome beat, and the order in which the jobs
leave the arbiter. An engine holds one pass at a time unless you give it a
larger depth, and a pass ends when its outcome beat leaves the arbiter. The
engine count is the default of ``BTH_SOFT_ENGINES`` in the shared package.
In each cycle the model first lets every engine with room take its head
word, so a word taken in a cycle is never given away or returned in it. It
then returns every untaken head word without a context whose engine holds
at least two passes more than another engine, counting the head register,
and last it moves at most one word into a head register. A returned word
keeps its age and can be chosen again from the next cycle. A RESUME is
taken by the engine's bth_ctx_resume and every other word by its bth_sort.

The tests check the pinning of a context's words to engine c mod N, queue
priority and age, the rule that a word without a context goes to the engine
holding fewer passes with ties to engine 0, one choice per cycle, the
give-way of an untaken head word to a word of a strictly more urgent queue,
the return of a stranded word to an engine that has become idle, the
precedence of a take over a give-way, the consumer of a RESUME, and an
arbiter that holds a job to its outcome beat and alternates. A replay of
the model's events on random traffic at two and three engines, with depths
of one to three passes, checks every load, take and return against these
rules. With one engine the order is checked against a pass-by-pass
derivation, both with the give-way and with the head word held until it is
taken, as bth_sort_queue did before the give-way. No RTL has been run
against the model.

Each top-level test generates its scenario while the shared build compiles,
and runs once both have passed. ``make test-models`` on its own runs its
parts one after the other. ``make formal`` runs its jobs side by side
(``FORMAL_PARALLEL``, by default all of them), and ``make mutants`` starts the
baselines of the tests with the most rows first. The sections Performance and
Coverage and mutants describe the toggle count and the coverage.

On this machine with 8 cores to itself, ``.ci/run`` on a clean clone of
commit 43344fa passed in 654 s with its stages side by side. Each stage's own
time includes the wait for the cores that the other stages held. The RTL and
testbench of that commit are those of commit 0017e0b, which passed in 661 s.
The model checks of commit 43344fa also held a part that tested the layout
report script, which has since been taken out of the repository. The run
has not been repeated without it, so its times were not measured again.

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 52

   * - Stage
     - Start (s)
     - Time (s)
     - Result
   * - venv
     - 0
     - 16
     -
   * - lint
     - 16
     - 199
     - passed
   * - test
     - 16
     - 550
     - 99 tests passed
   * - elab
     - 16
     - 259
     - passed
   * - formal
     - 16
     - 637
     - 5 of 5 jobs passed, ``cmdq_order`` 637 s
   * - mutants
     - 16
     - 252
     - 50 rows, 48 killed, M010 and M011 proved equivalent by eqy
   * - coverage
     - 568
     - 4
     - lines 99.2% (3,777 of 3,806), branches 99.3% (1,501 of 1,511), 38 of
       38 cover points

Before the stages ran side by side, ``.ci/run`` on a clean clone of commit
82c8f50 passed in 2,030 s with two to four layout runs sharing the machine.
Its stages ran one after the other, the model checks ran before the tests,
and the formal jobs ran one at a time.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Stage
     - Time (s)
     - Result
   * - venv
     - 23
     -
   * - lint
     - 30
     - passed
   * - test
     - 1,211
     - 95 tests passed
   * - elab
     - 70
     - passed
   * - formal
     - 303
     - passed
   * - mutants
     - 388
     - 43 rows killed, M010, M011 and M046 proved equivalent by eqy
   * - coverage
     - 5
     - lines 99.2% (3,667 of 3,696), branches 99.3% (1,465 of 1,475), 38
       of 38 cover points

Earlier clean runs took 2,544 s (commit 14622f7, beside up to six layout
runs) and 2,203 s (with the machine to itself). All three are above the half
hour that CI aims at.


Requirements and their top-level tests
--------------------------------------

Release 1.0 is the design whose ``VERSION`` register reads 0x00010000. The
table lists every feature of the requirements with the top-level tests that
cover it. Each test is an entry of ``TOP_TESTS`` in the Makefile, runs in
``make test``, and can be run alone with ``make test-top TESTS=<test>``. The
entry perf-toggle of the test summary is ``make perf-toggle``.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Feature
     - Top-level tests
   * - APB4 register access, ``o_pslverr`` causes, byte strobes, reserved
       bits, ``ID`` and ``VERSION``
     - top_regs_access, top_smoke
   * - Eight code profiles (n, k, b, extension, puncture mask, policy,
       ``ERASE_THRESH``, ``ACCEPT``) with ``PSTATUS``, and the profile copy
       taken at acceptance
     - top_regs_access, top_encode, top_profile_rewrite, top_profile_copy_race
   * - Four queue rings, ring registers locked while a queue runs, rings that
       wrap
     - top_regs_access, top_priority_tags, top_prod_during_fetch
   * - ``PROD`` written while descriptors are fetched
     - top_prod_during_fetch
   * - Interrupts (``DONE``, ``QERR``, ``ABORT_DONE``, ``CTX_EXPIRED``),
       ``IRQ_ENABLE``, W1C and the ``o_irq`` level
     - top_irq_w1c_race, top_status_err_full, top_ctx_abort, top_ctx_claims,
       top_resume_read_err
   * - Q-Channel accept, deny with work, wake by ``o_qactive``, held core
       writes while stopped, reset while stopped or denied, accept with a
       drained queue in ERROR
     - top_qchannel, top_qchannel_deny, top_qchannel_wake,
       top_qchannel_parked, top_qchannel_reset, top_qchannel_dropped_pass,
       top_qchannel_error_queue
   * - Strict priority of four queues, two descriptors prefetched per queue,
       13 tags on one queue and all 16 in use
     - top_priority_tags
   * - Status records in descriptor order per queue, up to four in flight, and
       only after their data writes are answered
     - every top-level test (scoreboard and memory checker),
       top_priority_tags, top_data_write_err_last, top_queues_complete_race,
       top_soft_order_queues
   * - ``ENABLE`` cleared with jobs in flight
     - top_enable_clear
   * - Abort with descriptors fetched, with jobs in the hard path, in the soft
       queue, in the soft engine and in selection with the next word's pass
       behind it, with contexts parked and with a context claim held
     - top_abort_fetched, top_abort_hdd, top_abort_soft_queue,
       top_abort_soft_engine, top_abort_soft_behind, top_abort_sel_next,
       top_ctx_abort, top_abort_held_claim
   * - Malformed descriptors, every reason and its precedence,
       ``MAL_RESUME_MASK``
     - top_malformed, top_ctx_profile_rewrite, top_ctx_expiry_resume
   * - Status write errors: ERROR state, drain count, restart, error during an
       abort, contexts freed
     - top_status_err_full, top_abort_status_err, top_ctx_status_err
   * - AXI error responses (SLVERR, DECERR, EXOKAY) on descriptor, data and
       RESUME reads and on the data writes of every path
     - top_desc_read_err, top_data_read_err, top_data_write_err_last,
       top_resume_read_err, top_resume_write_err, top_random_mix
   * - AXI4 bursts of 1 to 16 beats never across 4 KB, unaligned buffers,
       strobes, eight reads outstanding, ``o_rready`` and ``o_bready`` high
     - every top-level test (AXI monitor, buffers at random byte offsets, some
       across a 4 KB page), top_random_mix, top_prod_during_fetch
   * - ENCODE against reedsolo with random first roots, shortening and
       puncture masks
     - top_encode, top_random_mix
   * - RELEASE of held-back check symbols
     - top_release
   * - n = 256 with the extension symbol, in error, erased and held back
     - top_n256, top_soft_n256
   * - Syndromes with erasure flags, threshold erasures and the early exit on
       a zero syndrome
     - top_hard_threshold, top_hard_zero_syndrome_erased
   * - Hard errors-and-erasures decoding and its failure rules
     - top_hard_random, top_hard_d1_error, top_hard_bm_length,
       top_hard_erased_right, top_hard_all_held, top_too_many_errors
   * - One symbol per cycle on back-to-back words
     - perf_hard, top_short_codes
   * - Soft-path policies 0, 1 and 2
     - top_soft_policies, top_hard_d1_error_soft, top_resume_policies
   * - Soft queue by queue priority, input never dropped or blocked while the
       engine is busy
     - top_resume_no_stall, perf_soft, top_soft_attempts
   * - Stable counting sort, ties broken by position
     - top_soft_ties
   * - Column scaling and the Newton erasure decoder for any first root
     - top_soft_attempts, perf_soft
   * - Every GMD attempt in one pass, zero-discrepancy runs, odd d-1
     - top_soft_attempts, top_soft_zero_disc, top_soft_odd_check
   * - Each attempt's errors and values equal to reedsolo with the same
       positions erased
     - top_soft_attempts, top_soft_channel
   * - Selection by generalized distance under ``ACCEPT``, syndrome check,
       failures never written
     - top_soft_accept_limit, top_soft_accept_mid, top_soft_too_many,
       top_soft_tail_wrong, top_soft_correct, top_soft_d1_clean,
       top_soft_channel
   * - Soft engine clock gate shut and soft units idle on error-free hard
       traffic
     - perf-toggle
   * - 16 contexts, claims, ``CTX_NOT_FREE``, ``CTX_STATE`` and ``CTX_OWNER``
     - top_ctx_claims, top_ctx_all_parked
   * - Context timeout, ``CTX_EXPIRED``, ``CTX_RELEASE``, release of a busy
       context, timer stopped by the Q-Channel
     - top_ctx_claims, top_ctx_expiry_resume, top_ctx_release_busy,
       top_ctx_busy_pass, top_qchannel_parked
   * - RESUME equal to a fresh decode of the combined word, in batches, chains
       and reused contexts
     - top_resume, top_resume_batches, top_resume_chain,
       top_resume_chain_full, top_resume_reuse, top_resume_old_winner,
       top_resume_no_new_attempt
   * - Hard decision of a RESUME under policy 0 or 1
     - top_resume_hard_first, top_resume_policies, perf_resume
   * - RESUME with the context's profile copy
     - top_ctx_profile_rewrite
   * - Claims held until the owner's status write is answered, and a release,
       a short timeout, a failed write or an abort meeting them
     - top_park_race, top_held_claim_release, top_ctx_status_err,
       top_abort_held_claim
   * - A held claim stops only its own queue
     - top_held_claim_latency, with its bound from top_held_claim_baseline
   * - Reset under traffic, in a soft pass, with parked contexts, while
       stopped, and an APB access in the first cycle after it
     - top_reset_traffic, top_reset_soft_pass, top_ctx_reset,
       top_qchannel_reset, top_reset_first_access

Some cases of the specification have no top-level test. A RESUME in the
exact cycle of its context's expiry or release is placed only by the ctx
unit test (see Errors, races and reset). An APB write in the cycle a
quiescence request is accepted is run only by the qch unit test, as activity
on an input of the Q-Channel logic, so no ``PROD`` write meets that cycle.
Nothing tests an expiry in the cycle a held claim is decided, an expiry of a
context whose set-aside claim higher-priority queues delay past its first
parked cycle, a status write error in the cycle ``QERR`` is cleared, or a
DECODE with ``PARK`` in the cycle its context is freed by a drain. Operand
isolation has no test of its own and shows only in the toggle count.


Unit and test-plan figures
--------------------------

These are the budgets of the units and the bounds of this plan. The figures
are from the clean ``.ci/run`` of commit 82c8f50 given in Running the tests,
at seed 1, and have not been measured again in a clean run since the changes
to the soft queue, bth_hdd, bth_cmdq and bth_ctx_resume_build. The targets of
the requirements and their figures are in Bethel-RS, section Release 1.0.

.. list-table::
   :header-rows: 1
   :widths: 30 22 32 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - Queued soft decision, one pass ahead
     - <= 2,400 cycles
     - 998 cycles to the first ``o_awvalid`` and 902 to the decision (911
       and 817 for a pair of two profiles), commit 1353334
     - ``make perf-soft``
   * - Soft pass of ``bth_gmd`` alone, worst-case RS(255,223)
     - part of the 1,200-cycle budget
     - 322 cycles from tail record to last body row
     - ``make test-gmd``
   * - Selection alone, worst-case RS(255,223), end of pass to first and last
       data beat
     - part of the 1,200-cycle budget
     - at most 57 and 84 cycles
     - ``make test-sel``
   * - Starting values of a RESUME from the context bank, d-1 = 32 and 8
       symbols
     - part of the resume latency
     - 9 cycles
     - ``make test-newt``
   * - Body rows of a RESUME of RS(255,223) with 8 extra steps, from the end
       of the tail row
     - part of the resume latency
     - 49 cycles
     - ``make test-gmd``
   * - Output beats of 8 symbols taken by the packer, no backpressure
     - one a cycle
     - 1.000 cycles a beat
     - ``make test-dma``
   * - Resume pass from the RESUME request, d-1 = 32 and 8 symbols anywhere in
       the check positions
     - part of the resume latency
     - 36 to 42 cycles
     - ``make test-ctxres``
   * - Hard decision request of such a RESUME from its request, policy 0 or 1
     - part of the resume latency
     - 26 to 41 cycles
     - ``make test-ctxres``
   * - Back-to-back DECODE of short codes of one profile, 40-cycle memory,
       200 words a code
     - at most max(n, 2(d-1)+16, 32) cycles per word
     - Missed by every code with n >= L - 2, where L is the limit, and met by
       every code with n <= L - 3, over 25 codes at seeds 1 and 2 of commit
       3fb95de. The figures are in Performance, Short codes
     - ``make test-top TESTS=top_short_codes``
   * - Queue 0 DECODE behind back-to-back RESUMEs of queue 3 while the soft
       engine works through words of queues 1 and 2, doorbell to first AWVALID
     - at most 900 cycles (see Performance)
     - 471 to 520 cycles
     - ``make test-top TESTS=top_resume_no_stall``


Mutant runs
-----------

``make mutants`` applies each row of ``dv/mutants/table.tsv`` to its own copy
of the RTL in ``build/mutants``, builds the test named in the row and runs it.
A mutant is killed only when its test fails, which includes the testbench's
cycle watchdog. A mutant that does not build or that runs past its wall-clock
limit is not killed. A row leaves the table only when it no longer builds or
its line is gone, and the stage lists such rows.

Every test first runs once on the unchanged RTL, the tests with the most rows
first. Its mutants then reuse the baseline's vectors and Verilator runtime
objects, and every model is compiled with ``-O0`` (``MUTANT_OPT``), because
the C++ compile takes far longer than the run. The rows run on every core that the process may use (``nproc``), and
``MUTANT_JOBS`` sets another number. Each build gets an equal share of those
cores, so ``taskset -c 6,7 make mutants MUTANT_JOBS=2`` keeps the stage on two
cores.

A surviving mutant fails the stage unless ``dv/mutants/waivers.tsv`` holds a
row for it. A row either waives it with a reason, for at most two mutants, or
names an eqy setup that proves the mutant equivalent to the original. The
proof runs in the stage, and ``make mutant-eqy`` runs the proofs alone. Each
proof starts both designs from the state after one reset cycle. The file
holds three rows. M010 and M011 name an eqy proof, and M058 is waived by
reason (see the rows of the soft engines below).

.. list-table::
   :header-rows: 1
   :widths: 10 22 22 46

   * - Row
     - File
     - Survives
     - Proof of equivalence
   * - M010
     - ``bth_enc``
     - the encoder test
     - ``formal/eqy/bth_enc_m010.eqy``
   * - M011
     - ``bth_enc``
     - the encoder test
     - ``formal/eqy/bth_enc_m011.eqy``

The first 30 rows were drawn per unit once its tests passed, and Coverage and
mutants gives the later draws. A draw leaves the existing rows alone and
appends the new ones, and ``--limit`` must cover the new total, as in the
draws of seed 3. Without ``--kind``, half of the rows come from each kind and
an odd row goes to the kind the table holds fewer of. The draws of the first
36 rows gave it to control instead. A row whose line an edit moves follows
its line.

The test of a row is by default the unit's own test when its testbench
instantiates the file, or else the one unit testbench that does, for example
tb_ctxres for ``bth_ctx_resume``. You must name the test with ``--test`` for a
unit without a testbench of its own, such as ``rtl/common``, and for a file
that several testbenches instantiate. The script stops when the named test
does not exist or its testbench does not instantiate the file.
