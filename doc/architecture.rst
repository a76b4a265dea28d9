Bethel-RS Architecture
======================

Bethel-RS is built as a chain of streaming units between a descriptor engine
and an AXI4 manager. bth_cmdq fetches descriptors and turns them into jobs,
bth_dma reads each job's buffers and streams the symbols with their
reliabilities to the datapath, and the unit that finishes a job streams its
output back to bth_dma, which writes it and reports the job complete.
Decoding goes through the hard path at one symbol per cycle. Only words that
the hard path cannot correct, or whose profile asks for it, reach the soft
engine, which runs the time-domain modified Berlekamp-Massey algorithm of
Sorger, "A New Reed-Solomon Code Decoding Algorithm Based on Newton's
Interpolation", IEEE Trans. IT 39(2), 1993, sections V and VI.

What the block does at its ports is defined in the Bethel-RS Interface
Specification. This document describes how it is built.

::

                APB4                                 AXI4 64-bit manager
                 |                                           |
            +----v-----+  config   +----------+  desc rd  +--v-------+
    irq <---| bth_regs |---------->| bth_cmdq |<--------->| bth_dma  |
    Q-Ch <->|          |<----------|          | status wr |          |
            +----------+  events   +----+-----+           +-+------+-+
                                        | jobs              |      ^
                                        v                   |      | data,
                             input stream (symbol, rel) <---+      | outcome
                       +-----------+-------------+                 |
                       v           v             v                 |
                   bth_enc      bth_syn      bth_ctx               |
                       |           |       (word store,            |
                       |           v        16 contexts)           |
                       |        bth_hdd -------------------------->| hard
                       |           | hard failure or policy        |
                       |           v                               |
                       |        bth_sort -> bth_newt -> bth_gmd    |
                       |                                   |       |
                       |                                bth_sel -->| soft
                       +------------------------------------------>| encode


Clocks and reset
----------------

The block runs on one clock at 64 MHz (15.625 ns) with one synchronous
active-low reset. bth_regs and the Q-Channel logic sit on the free-running
clock. Everything else runs on a core clock behind a clock-gate wrapper that
stops only when the Q-Channel grants quiescence. Each soft engine has a gate
of its own behind it, open only while a word waits for that engine, a pass
runs or an output of the engine waits. The Q-Channel
request is the only asynchronous input and passes through the synchronizer
wrapper.


Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Role
     - Hands on
   * - bth_regs
     - APB4 completer, queue and profile registers, context timeout,
       interrupts, Q-Channel and core clock gate
     - queue configuration, aborts, profiles
   * - bth_cmdq
     - descriptor prefetch, strict priority, validation, job tags, context
       claims, in-order status records per queue, abort
     - jobs and status writes to bth_dma
   * - bth_dma
     - AXI4 manager with 8 reads outstanding, unaligned buffers, 4 KB
       splitting, packing of symbols with reliabilities, completion after the
       last write response
     - input streams, completions
   * - bth_enc
     - generator computed at job setup, LFSR encoder at one symbol per cycle,
       shortening, puncturing, release of held-back symbols
     - codeword stream
   * - bth_syn
     - syndromes at one symbol per cycle, erasures from held-back positions
       and the erase threshold, erasure locator, zero-syndrome early exit,
       the new symbols of a RESUME into its context's slot
     - syndrome record, or a RESUME request to the soft queue
   * - bth_hdd
     - errors-and-erasures Berlekamp-Massey, Chien search and Forney at four
       or more positions per cycle, correction of the stored word
     - hard result, or the payload and then the slot of a word to the soft
       queue
   * - bth_hdd_resume
     - inside bth_hdd, erasures and erasure locator of a RESUME's combined
       word from its context slot and the positions still held back
     - hard decision record of a RESUME
   * - bth_sort_queue
     - soft queue with one entry for every word store slot, served by queue
       priority and age, the payload RAM and one head register per soft
       engine
     - words to bth_sort, RESUME requests to bth_ctx_resume, of each engine
   * - bth_soft
     - one soft engine, with its clock gate, its pass count and the units
       from bth_sort to bth_sel
     - outputs, slot frees, hard decision requests
   * - bth_soft_pass
     - inside bth_soft, the enable and force-open term of the engine's clock
       gate and the pass count, on the core clock
     - gate enable, pass count and busy of the engine
   * - bth_soft_out
     - two instances, each leading one output of every engine to bth_dma a
       job at a time
     - soft results
   * - bth_sort
     - histogram and stable counting sort of the reliabilities, eight or more
       per cycle
     - tail of the Newton order
   * - bth_ctx_resume
     - context records, new syndromes and tail order of a RESUME, hard
       decision request of a RESUME with policy 0 or 1
     - tail of every pass, hard decision requests to bth_hdd_resume
   * - bth_newt
     - column multipliers in closed form, erasure decoder on 32 lanes
     - starting values of the tail
   * - bth_gmd
     - time-domain modified Berlekamp-Massey on 32 lanes, step script, body
       state save and load
     - candidate values
   * - bth_sel
     - root count, erasure and error values, generalized distance, syndrome
       check, decision and write-out
     - soft result
   * - bth_ctx
     - word store for words in flight, 16 contexts, ownership, timers
     - storage for the other units


Streams and job headers
-----------------------

Every link between units is a valid/ready stream. A valid, once raised, holds
with a stable payload until it is taken, except at the soft queue's head
registers (see Soft engine). Each stream carries a job header
ahead of its data, with the job tag, queue, operation, profile copy, park
flag, context and mask, so every stage finds the fields it needs without a
side table. The exception is the hard path inside bth_hdd, whose stages carry
only the slot, the tag and the code fields they use, because a word's header
and syndromes wait in the soft queue's payload RAM (see Hard path). Output
streams carry the job's data symbols in output order, one to eight symbols a
beat, and then one outcome beat. bth_enc sends one symbol a beat at the input
rate, and bth_hdd and bth_sel send one word-store row a beat. bth_dma's
packer places a beat's symbols on consecutive bytes from the job's current
address, so a beat can complete one 64-bit AXI beat and start the next. A job
that hits an error or an abort sends only its outcome beat.

Errors and aborts ride the streams as flags. bth_cmdq also drives a level per
job tag that is high while the tag's queue is aborting, and every place where
a job can wait watches it.


Job path
--------

bth_cmdq prefetches up to two descriptors per queue, picks the next job by
strict priority (queue 0 first), checks it, copies its profile, claims its
context if it has one and gives it one of 16 tags. One queue holds at most 13
tags, so the other queues can always get one. bth_dma takes the job and
streams its input to bth_enc (ENCODE and RELEASE) or to bth_syn and the word
store (DECODE and RESUME).

Jobs enter the datapath in issue order and leave it out of order, because a
soft pass takes longer than a hard decode. Every issued job returns exactly
one completion, from the unit that holds it last (bth_enc, bth_hdd or
bth_sel). bth_cmdq completes by itself only descriptors it never issued
(malformed, refused by a context claim, or fetched but not issued before an
abort). bth_dma counts the outstanding data writes of each tag and forwards
the completion only after the last write response, with any write error
folded in. A status record therefore never overtakes its data, and a write
error never needs a second completion.

bth_cmdq keeps completions in a reorder table and writes status records in
descriptor order per queue, with up to four writes of a queue in flight so
that the write response latency does not limit the job rate. It frees a tag,
and any context the job holds, only after the status write has been
answered, and moves ``CONS`` at the same time. Writes still in flight when an
earlier record of the queue fails are answered as drains. A tag is never reused while any unit can still refer to it.
The one exception is the soft pass of a RESUME that the hard path has
completed, which only waits for its verdict and is then dropped (see
Contexts and incremental redundancy).


Hard path
---------

bth_dma zips each symbol with its 4-bit reliability, and the stream enters
bth_syn and a free stream slot of the word store together. bth_syn inserts
zero symbols at held-back positions, erases symbols below the profile's
threshold, runs the d-1 Horner syndromes and builds the erasure locator one
factor per erasure. A word whose syndromes are all zero needs no decoding,
and bth_hdd only copies its data out of the word store.

bth_hdd is three pipeline stages behind bth_syn, so four words are in flight.
The first stage takes the syndrome record, runs Berlekamp-Massey from the
erasure locator and forms the evaluator. The second runs the Chien search and Forney at four positions per
cycle over every position and keeps the error values. The third reads the
stored word and streams the corrected data out a row a beat, with every
correction of the row applied. The output has a
stage of its own because the failure checks need the whole Chien pass before
the first data symbol may leave, and a combined stage would take about
n/4 + k cycles per word, more than n for RS(255,223). With 2(d-1) + 2 cycles
in Berlekamp-Massey, one symbol per cycle holds for n >= 2(d-1) + 1. The
checks that decide a failure (root count, degree and register
length must agree, 2e+s <= d-1, nonzero values at non-erased roots, no
correction with s = d-1) are listed in the interface specification, section
Hard-decision decoding. For n = 256 the extension symbol enters only the last
syndrome, and its error value is the final discrepancy when the first d-2
syndromes already fix the locator.

A failed word goes to the soft queue when its policy is soft on failure or
the job may park, and otherwise completes FAILED. With policy soft always
every word goes to the soft queue.

The header and syndromes of a word are needed again only if it goes to the
soft queue, so the first stage writes them once, as it takes the record,
into the soft queue's payload RAM at the word's slot. It writes only a word
that may go to the soft queue (policy soft always, or a decode or early
failure under policy soft on failure or with ``PARK``), so an error-free
word that takes the early exit writes nothing. The stages behind it carry
the slot, the tag and the code fields they use, and the output stage hands
over only the slot. The payload RAM has one write port, which a RESUME
arriving from bth_syn takes first. The first stage takes no record in that
cycle, which costs the hard path at most one cycle for each RESUME.

A RESUME takes the same input stream. bth_syn writes each new symbol and its
reliability into the context's slot at the position that the descriptor
``MASK`` names, one beat a cycle, and forms no syndromes and no record for
bth_hdd. When the last write has reached the word store, bth_syn offers the
RESUME request (header and slot) to the soft queue. A read error of the
RESUME is kept in a flag per context beside the request, because the request
has no field for it, and bth_ctx_resume reads the flag when it takes the
request. The input stream therefore never waits for the soft engine.

bth_hdd has a second record input for the hard decision of a RESUME, fed by
bth_hdd_resume. The two inputs take turns at the first stage when both
wait, so neither can hold the other off. A RESUME record runs through the
same three stages as a DECODE, and a RESUME that succeeds writes its data
and its outcome (OK or CORRECTED) from the output stage. A RESUME that fails
never goes to the soft queue and writes nothing, because its soft pass is
already under way. In both cases the output stage posts a verdict (the tag
and an ok bit) as it takes the word, ok when it sends the job's outcome
itself. The verdicts wait on the core clock until bth_sel takes them, in a
queue of eight for each soft engine, so an engine's clock may be stopped when
one is posted. A verdict goes to the queue of the engine that owns the
RESUME's context slot. The RESUME passes of one engine reach its bth_sel in
the order of their hard requests, because bth_ctx_resume, bth_newt, bth_gmd
and bth_sel keep pass order, and so do bth_hdd_resume and the three stages,
which take the requests of the engines one at a time. A queue rather than
a table by tag is needed because a RESUME that the hard path completes frees
its tag at its status write, which can come while its soft pass is still in
bth_gmd, and the tag can then be issued again. The old pass only carries the
tag to its verdict, and an abort of the new job only makes it drop sooner. A
queue never fills, because it holds more verdicts than its engine holds
passes.


Soft engine
-----------

Each soft engine runs one pass at a time, and a build has one or two engines
(see Soft engines). Waiting words keep their word store slots, so the input
stalls when the store is full and nothing is dropped. The soft queue serves
the highest-priority queue first and the oldest word within a queue.

bth_hdd hands a word to the soft queue (bth_sort_queue) by its word store
slot, and keeps no outcome for it. Its header and syndromes are already in
the queue's payload RAM, written when bth_hdd took its record. The hand-off
leaves from the output stage after the word's rows have drained, so no read
of the slot is still in flight. bth_syn hands over RESUME requests (header
and slot) on a second input, and the queue writes the header into the
payload RAM as the request arrives. A RESUME's entry carries no syndromes,
because bth_ctx_resume forms them. The queue sits on the core clock and
holds one entry for every word store slot (8 stream slots and 16 context
slots), indexed by the slot. A slot holds at most one waiting word, so the
queue never refuses one, and bth_hdd's output stage never waits for the
soft engines. The hard decision of a RESUME relies on this, because bth_sel
waits for that decision. Both inputs can push in the same cycle, and the
word from bth_hdd then counts as the older one.

The choice runs on small fields in flops: a valid bit and the queue of each
slot, and one arrival-order bit for each pair of slots (276 bits). Words are
offered from a head register per engine, because the choice and the
consumers' logic behind it do not fit one cycle. At most one entry moves
into a head register per cycle, chosen on the entries as they are in that
cycle. The queue reads the moved entry's payload from the RAM in the cycle
of the move, loads it into the head register in the next cycle and offers
the word from the cycle after. An entry is in the array only after its
payload or header has been written, so a read never meets a write of the
same address, for which the SRAM macros define no result. The queue offers
a RESUME to bth_ctx_resume and every other word to bth_sort, so a RESUME is
never sorted again.

An offered word stays in the head register until its engine takes it, with one
exception at any engine count. When a word of a strictly higher-priority queue
that the same engine may run is waiting and the offered word has not been
taken, the offered word gives way. It goes back into the array with its age,
and the more urgent word moves in as the move of that cycle. A queue 0 word
therefore never waits behind an untaken word of a lower-priority queue. A take
always wins over a give-way in the same cycle, so a word never changes or
drops in the cycle it is taken. bth_sort and bth_ctx_resume sample the word
only at the take, so a word that is replaced before it is taken does no harm.
The queue's stability assertion allows exactly the changes of give-way and of
stranding (see Soft engines), and the consumers do not assert that their
request holds.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Link
     - Signals
     - Use
   * - Payload write, from bth_hdd
     - ``i_payload_write``, ``o_payload_free``, ``i_payload``
     - header, slot and syndromes of a word as bth_hdd takes its record.
       ``o_payload_free`` is low while a RESUME arrives, and bth_hdd then
       takes no record
   * - Word, from bth_hdd
     - ``i_word_valid``, ``o_word_ready``, ``i_word_slot``
     - slot of a word that goes to the soft path
   * - RESUME, from bth_syn
     - ``i_res_valid``, ``o_res_ready``, ``i_res``
     - header and slot of a RESUME
   * - Offered word, per engine
     - ``o_sort_valid[e]``, ``i_sort_ready[e]``, ``o_resume_valid[e]``,
       ``i_resume_ready[e]``, ``o_out[e]``
     - header, slot and syndromes from engine e's head register, to its
       bth_sort, or to its bth_ctx_resume for a RESUME
   * - Pass count, per engine
     - ``i_passes[e]``
     - passes that engine e has taken from its head register and not yet
       ended
   * - Busy
     - ``o_busy``
     - an entry or a head register holds a word

bth_sort, bth_ctx_resume, bth_newt, bth_gmd and bth_sel of an engine run on
that engine's gated clock (see Soft engines). An aborted word still flows
through bth_sort and bth_newt, whose times are bounded, and bth_gmd ends its
pass at once.

Order and tail
~~~~~~~~~~~~~~

The Newton order puts the most reliable positions first, breaks ties by
position and ends with the held-back positions. Only the tail, the last d-1
places, drives the algorithm. The order inside the head changes no value at
any position, so bth_sort ranks every position but passes on only the tail.
It reads the reliabilities back from the word store after the hard decision,
never during input, so its enables stay low on traffic the hard path handles.

Column multipliers and erasure decoder
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decoder treats the code as a generalized RS code. Every quantity the
engine needs reduces to the dual column multiplier of a position,
w_t = z_t^-(b+d-2) with z_t its location (w = 1 for the extension symbol), so
bth_newt and bth_gmd form the value scale of a position from its exponent as
the position is used. Nothing is cached per profile, nothing comes from
software and no table beyond the field tables is needed. bth_newt erases
the tail and solves for it from the syndromes, which is the generalized
encoder of the paper at O(d^2) on 32 lanes. No step forms a product over the
head position by position, because that costs O(nk) and misses the latency
budget. The results are each tail position's time-domain syndrome in
evaluation form and, for held-back positions, the re-encoded value a resume
needs.

Two phases of a pass
~~~~~~~~~~~~~~~~~~~~

bth_gmd has one array of 32 lanes and runs a pass in two phases.

1. The tail row holds the d-1 tail positions, one per lane. The
   discrepancies live only there, so every decision of the algorithm
   (discrepancy search, shift, force to zero, swap and the skip of zero
   discrepancies) is taken on this row at one step per cycle. Each step is
   recorded in a step script of at most 2(d-1) entries with its kind, two
   scalars and location. After the step that completes an attempt, the row's
   values go to bth_sel as that candidate's tail values.
2. The body rows hold 32 positions each in position order. Each row is
   computed from its positions, runs the whole script at two steps per
   cycle and sends its values at every checkpoint to bth_sel. The lanes
   carry the locator, K and derivative values of both polynomials. A second
   register set holds the next row while the current one steps.

The attempts erase the last s = d-1-m places for m = 0, 2, 4 and so on, while
s covers the held-back positions. For odd d-1 the erasure counts are odd,
which corrects everything the even counts would and more.

Selection
~~~~~~~~~

bth_sel scores every candidate as its values pass and keeps only what the
chosen one needs, so no step of the script is run a second time. At each
tail checkpoint it marks the tail roots (lanes below m with a zero locator
value) and the erased lanes with a nonzero discrepancy, adds their
reliabilities to the candidate's distance and writes one numerator and one
denominator per tail lane to the candidate table. The table holds four rows
of 128 bits per candidate, so each checkpoint holds the tail stream for four
cycles. The m = 0 attempt keeps its starting values, sigma over 1, so its rows
are not stored and the values are read from the starting row instead.

For each body beat bth_sel counts the head roots, adds twice their
reliabilities to the distance and queues each root with its K and derivative
values, at most 16 per candidate. The reliabilities are read from the word
store at least one body row ahead of the beats. A beat takes one cycle, and
one more for every root after the first.

After the end beat arrives, bth_sel picks the accepted candidate with the
lowest distance in two compare stages (the best of each group of four
candidates, then the best of the groups), and a tie goes to the larger m.
The d-1 attempt is taken only when no other candidate is left. bth_sel
loads the chosen candidate's head roots two a cycle from two queue banks,
evaluates T(x) at them by Horner's rule on 16 lanes, two coefficients a
cycle, and forms one correction per cycle with one inverse and a few
multipliers. Head corrections go out in the cycles that the tail corrections
leave free. The value scale z^(b+d-2) comes from the exponent
(n'-1-t)(b+d-2) modulo 255, which a small multiplier and an end-around-carry
fold produce. Each correction then adds its term to every syndrome of the
received word on d-1 check lanes, which start in eight groups of four so
that the last correction is checked four cycles after it is formed. If a
syndrome stays nonzero, the candidate is dropped and the choice runs again.
Data is written only after a check passes, so a corrected word is always a
codeword.

bth_gmd starts its body rows as soon as the tail row is done, while the last
tail checkpoint can still wait at bth_sel, so bth_sel takes body beats only
after that checkpoint is in.

The values need the starting row, so bth_sel takes the end beat only after a
check has passed or every candidate has failed. It then reads the data rows
from the word store, adds every correction of a row to that row's beat and
frees the slot with the outcome. For d-1 = 32 the first data beat leaves at
most 57 cycles after the end beat when no check fails (``make test-sel``),
and the 223 data symbols of RS(255,223) leave in 28 beats.

Every candidate, not only the d-1 attempt, is accepted only when its
distance is under the profile's acceptance limit, because an attempt that
erases many symbols finds a codeword for most random words. The d-1 attempt
leaves no check and is taken only when no other candidate is accepted. The
interface specification, section Soft-decision decoding, states what each
setting of the limit costs.


Soft engines
------------

A build has one or two soft engines. The count is the constant
``SOFT_ENGINES`` of bth_pkg, which comes from the define
``BTH_SOFT_ENGINES`` and is 1 by default. The one-engine build is the
reference and the default. You make a two-engine build by adding
``ENGINES=2`` to a make target that builds a model, for example
``make test-top ENGINES=2 TESTS=top_eng_soft_always``. This defines
``BTH_SOFT_ENGINES=2`` and keeps the objects in folders of their own (the
top-level tests in ``build/top-e2``), so both builds can sit side by side.
``make lint`` and ``make elab`` check both counts. Software reads the count
from ``CONFIG``. The hard path, the ports of bth_top and the descriptor
format are the same in both builds, and every unit also works at one
engine.

Engine
~~~~~~

Each engine is one bth_soft, placed by the generate loop ``g_soft[e]`` of
bth_top as ``g_soft[e].u_soft``. It contains its own clock gate
(``u_soft_gate``, fed by the core clock and forced open in test mode and in
reset) and the units ``u_sort``, ``u_ctx_resume``, ``u_newt``, ``u_gmd`` and
``u_sel`` on the gated clock ``soft_clk``. The gate enable and the pass count
are in the leaf bth_soft_pass (``u_pass``), so bth_soft itself holds only
instances and wiring. The soft queue, the pass counts, the verdict queues
and the output arbiters are on the core clock.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Link
     - Signals
     - Use
   * - Head register
     - ``i_sort_valid``, ``o_sort_ready``, ``i_resume_valid``,
       ``o_resume_ready``, ``i_req``
     - the word that the soft queue offers to this engine
   * - Read errors
     - ``i_req_err``
     - read error flag of a RESUME, per context
   * - Word store reads
     - ``o_rd_valid``, ``i_rd_ready``, ``o_rd``, ``i_rd_rsp_valid``,
       ``i_rd_rsp_data``
     - three readers, bth_sort, bth_sel and bth_ctx_resume
   * - Slot free
     - ``o_free_valid``, ``o_free_slot``
     - bth_sel's free of a slot
   * - Hard decision
     - ``o_hard_valid``, ``i_hard_ready``, ``o_hard``
     - request of a RESUME with policy 0 or 1, to bth_hdd
   * - Verdict
     - ``i_verdict_valid``, ``o_verdict_ready``, ``i_verdict``
     - the head of this engine's verdict queue in bth_hdd
   * - Outputs
     - ``o_sel_out_valid``, ``i_sel_out_ready``, ``o_sel_out``,
       ``o_res_out_valid``, ``i_res_out_ready``, ``o_res_out``
     - output beats of bth_sel and of bth_ctx_resume, to the two output
       arbiters
   * - Aborts
     - ``i_abort_tags``
     - abort level of every tag, the same for every engine
   * - Pass count
     - ``o_passes``
     - passes taken and not yet ended
   * - Busy
     - ``o_busy``
     - a unit is busy or the pass count is not zero

The pass count rises when the engine takes a word from its head register
and falls once for every pass, when the pass ends. A pass ends when bth_sel
returns to idle, whether it wrote an outcome, failed, was aborted or was
dropped after an ok verdict, or when bth_ctx_resume sends the outcome of a
RESUME that it ends itself. The count runs on the core clock, so it settles
while the engine's clock is stopped, and it finds bth_sel's return to idle
one cycle late from bth_sel's header ready. Assertions in bth_soft_pass
check that the count never goes below zero or above the 24 word store
slots, and that it is zero whenever every unit is idle. bth_top shows the
counts as ``engine_passes[e]``.

Pinning
~~~~~~~

Context c belongs to engine c mod ``SOFT_ENGINES``, so at two engines the
even contexts run on engine 0 and the odd ones on engine 1. A DECODE with
``PARK`` waits in slot 8 + c and a RESUME uses the same slot, so a word is
pinned exactly when its slot is a context slot, and it runs on the engine
that ``slot_engine()`` of bth_pkg gives for the slot. A DECODE without
``PARK`` waits in a stream slot and may run on either engine. Each engine
keeps the banks of all 16 contexts (see Memories of two engines), and pinning
makes sure that only the engine of a context reads or writes that context's
entries.

Soft queue
~~~~~~~~~~

The soft queue keeps its 24 entries, indexed by the slot, and one head
register per engine. An engine holds the passes of its pass count plus the
word in its head register. The queue follows these rules in every cycle:

#. An engine may run the entries pinned to it and the unpinned entries.
#. An engine can receive an entry into a free head register, or in place of
   its offered word when that word has not been taken and the entry is of a
   strictly higher-priority queue (give-way). It can receive an unpinned
   entry only when it holds the fewest passes of all engines, or, for a
   give-way, at most one pass more than the fewest.
#. At most one entry moves into a head register per cycle. It is the oldest
   entry of the highest-priority queue (queue 0 first) among the entries
   that some engine can receive, and it goes to the engine that can receive
   it and holds the fewest passes, the lower index on a tie. An entry in a
   head register is no longer a candidate.
#. A word that gives way goes back into the array with its age, and the
   urgent entry moves in as the move of the cycle.
#. An unpinned word in a head register that its engine has not taken goes
   back into the array when the engine holds at least two passes more than
   the fewest. It is then moved to an engine with fewer, so that a word is
   never stranded behind a long pass while another engine idles.
#. A take wins over a give-way and a return in the same cycle, so a word
   never changes or drops in the cycle it is taken.
#. A RESUME is offered to the engine's bth_ctx_resume (``o_resume_valid[e]``)
   and every other word to its bth_sort (``o_sort_valid[e]``).

The limit of one pass above the fewest in rule 2 keeps a give-way from
handing an engine a word that rule 5 would send back in the next cycle.

The rule of the fewest passes keeps a second word off an engine that is
still busy with the first. Two RS(255,223) words that fail hard 256 cycles
apart therefore run on both engines at once, where "engine 0 first" would
queue the second behind the first for about 998 cycles. A pinned word waits
for its own engine even when the other one idles, while unpinned words of
lower priority pass on the other engine. bth_top shows the offered word of each
engine as ``queue_head[e]``, with ``sort_req_valid[e]``,
``sort_req_ready[e]``, ``resume_req_valid[e]`` and ``resume_req_ready[e]``.
A take is valid and ready high in one cycle, and ``queue_head[e].hdr.tag``
names the job.

Word store, hard decisions and outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The word store serves its readers through its one port. The two readers of
the hard path, bth_hdd's output stage and the row reads of bth_hdd_resume,
come first, in that order, and a soft reader never keeps them waiting. The
three readers of each engine (bth_sort, bth_sel and bth_ctx_resume) share the
remaining cycles round robin, and the round robin moves only on a grant to
one of them. The hard path's throughput is therefore the same at either
engine count. The store takes slot frees from bth_hdd and from the bth_sel
of each engine.

bth_hdd takes the hard decision requests of every engine's bth_ctx_resume
one at a time, round robin from the engine served last, so a waiting request
is passed at most once by each other engine. Each verdict goes to the verdict
queue of the engine that owns the request's context slot. The queues are
eight deep like the one queue of a one-engine build, and each keeps its
engine's verdicts in the order of that engine's hard requests. bth_hdd
stays busy while any queue holds a verdict.

Two arbiters (bth_soft_out) lead the outputs of the engines to the
unchanged ports of bth_dma. ``u_sel_out`` takes the output beats of every
bth_sel and ``u_res_out`` those of every bth_ctx_resume. Each holds its grant
(``grant``, the engine index) from the first beat that an engine offers to
the job's outcome beat (``is_outcome`` of ``out_beat_t``), so the beats of
two jobs never mix. When both engines offer, the arbiter alternates between
them. A job that sends only an outcome beat, such as a FAILED word, waits at
the arbiter while the other engine writes out its data. Jobs can therefore
complete in another order than the engines took them, and bth_cmdq's reorder
table still writes the status records of each queue in descriptor order.

Clock gates
~~~~~~~~~~~

The enable of each engine's gate (``clk_enable`` in bth_soft) is high
while:

* a word is offered in the engine's head register,
* bth_sort, bth_ctx_resume, bth_newt, bth_gmd or bth_sel of the engine is
  busy or holds a request, which covers bth_ctx_resume's hard decision
  request,
* bth_sel or bth_ctx_resume offers an output beat to its arbiter,
* bth_sel offers a slot free,
* a word store read of the engine is pending or its data is returning.

These are the terms of the single gate of a one-engine build, taken for the
engine's own signals, except that a word waiting elsewhere in the soft queue
no longer opens the gate. The output beat term must stay although the
arbiter now sits between bth_sel and bth_dma. A bth_sel that offers only the
outcome beat of a FAILED word while the arbiter serves the other engine has
no other reason to run. If its clock stopped, the arbiter could take the
beat while bth_sel's valid flop saw no edge, and the beat would be taken
twice. With the term, the clock runs until the beat is taken. An engine
whose head register is empty and whose units are idle keeps its gate
closed, so error-free traffic wakes neither engine.

Busy and quiescence
~~~~~~~~~~~~~~~~~~~

An engine is busy while any of its units is busy or its pass count is not
zero. The core is busy, and the Q-Channel denies a request, while any unit of
the core is busy, the soft queue holds an entry or a head word, or any engine
is busy. A policy 1 RESUME that the hard path corrects has its status
record written and its queue drained while its soft pass still runs, to be
dropped at its verdict. Its pass count keeps its engine busy until bth_sel
drops the pass, so a quiescence request in that window is denied.

Memories of two engines
~~~~~~~~~~~~~~~~~~~~~~~

Every memory of the units from bth_sort to bth_sel sits inside bth_soft, so
the second engine repeats the context banks (context records, head-root
queue, head-part summaries, starting value bank and body state bank, 29
macros) and the candidate table (4 macros). Counted from the table in
Memories, a two-engine build has 81 macros against 48, which ``make synth
ENGINES=2`` confirms. Each engine keeps all 16 contexts in its
banks although pinning lets it use only 8. Halving the banks to 8 contexts
per engine halves their depth, and with no 128-row macro the block would
still grow to about 69 macros.

The requirement is that both engines together use no more context-bank
macros than the one engine of today. It is to be met by half-width,
full-depth macros with two accesses a vector, or by one bank set shared by
both engines through a port arbiter, and the resume latency must still hold.
Neither is built yet (Bethel-RS Design Review, finding 25).


Contexts and incremental redundancy
-----------------------------------

bth_ctx owns every context state change and runs every timer, so a claim,
a resume, an expiry and a release of one context are ordered in one place.
A DECODE that may park claims a free context at acceptance, and bth_syn
writes its word into the context's own slot of the word store (slot 8 + c)
instead of a stream slot. The store ignores a free of a context slot by
bth_hdd or bth_sel, so the word stays in place while the context is parked.

bth_ctx_resume sits on the tail stream between bth_sort and bth_newt. For
every pass whose job holds a context it records the syndromes, the tail of
the Newton order, the tail reliabilities and the reliability sum in the
context's record. When such a pass fails with held-back positions left,
bth_sel reports FAILED_PARKED, and bth_cmdq parks the context in the cycle
it sets DONE[q] for the status record, instead of freeing it.

A job's status record is in memory before its write response returns, and
software may name the context again as soon as it reads the record. bth_cmdq
therefore names every job whose status write starts, and bth_ctx marks a busy
context whose owner is named. A claim on a marked context is held with its
ready low until the owner's tag free parks or frees the context, and is then
decided on that state.

bth_cmdq never offers a claim that bth_ctx would hold, because the accept
stage handles one descriptor at a time and a held claim would stop every
queue. bth_cmdq_hold keeps a copy of the mark for every context, built from
the claims granted to bth_cmdq, the status write starts and the tag frees
that bth_ctx also receives. It compares a status write start with the owner
tags one cycle late, because the tag that names the write comes at the end
of the longest path of the status unit, and still marks the context in the
same cycle as bth_ctx does. When the claim step finds its context marked, the
accept stage moves the job record to a register of its queue and returns to
the pick, so the other queues go on. A queue with a job set aside takes no new
descriptor. From the cycle of the owner's tag free the set-aside job is its
queue's candidate at the pick, under the same strict priority, and it goes
straight to the claim step, where its claim is offered in the first cycle
the context is parked or free. A claim once offered stays offered until it
is taken. The ctx_owner proof shows that the copy equals the mark of
bth_ctx_table in every cycle, so an offered claim always finds ready high.
The four job records and the copy add about 980 flops and 3,000 cells to
bth_cmdq (``make synth TOP=bth_cmdq``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Contents
   * - ``retry_valid_r``, ``retry_job_r``
     - per queue, the job record set aside and its valid bit
   * - ``claim_offered_r``
     - the claim on offer was not taken in the last cycle
   * - ``busy_r``, ``owner_r``, ``writing_r``
     - per context in bth_cmdq_hold, whether a claim of bth_cmdq holds it,
       the owner's tag, and whether the owner's status write has started

A RESUME claims its context by compare-and-set, and an expiry or a release
in the same cycle wins. bth_cmdq gives the job the context's profile copy,
with the positions still held back after this RESUME in place of the
puncture mask. bth_syn writes the new symbols into the context's slot (see
Hard path), and the request waits in the soft queue like any failed word.
The rows of a RESUME are partial, so the word store writes them through
bth_ram_sp_masked with a write mask of the lanes the RESUME filled (the bit
mask ``A_BM`` of the IHP SG13G2 macro). A read-modify-write would take the
store's single port for two cycles a row and stall the input stream.

bth_ctx_resume takes the request from the queue, and bth_ctx_resume_build
does the work of the RESUME while bth_ctx_resume keeps the records, the
merge with bth_sort's output and the outgoing registers. bth_ctx_resume_build
reads the rows of the slot that hold new symbols on a word store reader port
of its own, and loads the context's record. It adds the syndromes of the new
symbols to the recorded ones by a Horner run from the first new position to
the end of the word (the positions before it would leave the lanes at zero),
and builds the tail: the recorded tail's received places, then the new
symbols sorted among themselves, then the positions still held back. A pass
over the check positions, four a cycle, places the held positions and names
the lane of the last pass of every new symbol. Only held-back positions
receive symbols, so the tail of a RESUME holds the same positions as the
first pass's tail.

The held places written in one cycle are consecutive, so each held position
goes to the write port of its tail place modulo four, and every tail place
is written from one held-position port rather than four. The new symbols are
placed one a cycle, the most reliable first and the lower position on a tie.
A tree of pairwise choices over the 32 new-symbol lanes picks the next one,
and the pick is registered before it is written into its tail place, so the
choice and the write to every place are separate paths.

For a RESUME whose profile copy has policy 0 or 1, bth_ctx_resume sends the
hard decision request (``resume_hard_t``: header, slot, the positions still
held back and the syndromes of the combined word, held positions as symbol
0) as soon as the syndromes are formed, which is before its pass leaves. The
record rows are loaded from the top, where the syndromes sit, so the request
does not wait for the whole record. A RESUME that has sent its request always
goes on to bth_newt, even when it is aborted, because bth_sel waits for the
verdict of its pass. A RESUME that bth_ctx_resume completes itself sends
none, and so does a policy 2 RESUME. The soft pass thus runs beside the hard
decision.

bth_ctx_resume acts on an abort one cycle after its tag rises, from a
register that samples the tag at the take of the request and in every later
cycle of the job. The abort tags therefore have no path to the sort ready,
which bth_sort reads in the same cycle. A RESUME whose tag rises in
the cycle it sends its hard request or leaves as a pass goes on to bth_newt,
and the units after it complete the job ABORTED because the tag stays high
until the job has completed. An abort in the cycle the request is taken is
seen with the request.

The request then continues the context's last pass instead of starting a new
one. The last pass never processed its held-back lanes, so every value that
depends only on the other lanes, and every step it took, is still valid for
the combined word. Each unit keeps the part of the context state that it
reads, in a bank beside it, written during every pass whose job holds a
context:

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Unit
     - State kept per context
     - Use at a RESUME
   * - bth_ctx_resume
     - syndromes, tail order, tail reliabilities, reliability sum
     - new syndromes by Horner, the RESUME tail order
   * - bth_newt
     - tau, sigma and T'(tau) per tail lane, and T
     - starting values without the erasure decoder
   * - bth_gmd
     - script length and checkpoint count, and the final values of every
       body row (Lambda, Lambda' and K of both sets)
     - body rows continue with only the extra steps
   * - bth_sel
     - every candidate's head roots, and its head-root count and
       reliability sum
     - old candidates scored again without body values

bth_ctx_resume hands bth_newt the source lane of every lane of the RESUME
order and the new symbols by lane. bth_newt takes the saved starting values
in that order and adds each new symbol's share u = y T'(tau) w to its lane's
sigma, where w is the dual column multiplier of the position, so no division
and no product over the head is needed.

bth_gmd runs the tail row again from these starting values. That run is a
fresh pass in the RESUME order, so its script begins with the last pass's
script word for word, and its tail beats carry every old and new checkpoint
with the discrepancies of the new symbols. The tail row is run again rather
than continued from a saved row because the old checkpoints' discrepancies
are exactly what the rescoring of the old candidates needs, and a rerun costs
at most 2(d-1) steps. The body rows are loaded from the bank, take only the
steps after the saved script length, report only the new checkpoints, and
are stored back. When the RESUME adds no attempt, no body row runs.

bth_sel scores a new candidate as in a first pass. An old candidate keeps
its codeword and its head roots, so its head part comes from the summary
and its tail part is scored from the tail beat with the new symbols. Every
old candidate is scored again in this way, not only the d-1 attempt,
because an arrived symbol moves the distance of every candidate that it
agrees or disagrees with. A winning old candidate reads its head roots from
the context's region of the head-root queue. The result equals a fresh
decode of the combined word in the RESUME order, which the link monitor
checks beat for beat.

A RESUME with policy 0 or 1 also gets the hard decision of the combined
word, which must match a fresh DECODE with PARK of that word. As
bth_ctx_resume forwards such a pass to bth_newt, it sends bth_hdd_resume the
header, the slot, the positions still held back and the syndromes of the
combined word, and the hard decision then runs beside the soft pass.
bth_hdd_resume reads the reliability rows of the context slot one a cycle
and marks as erased every received position below ``ERASE_THRESH`` of the
profile copy and every position still held back, whatever its slot entry
holds. It counts the erasures as the rows return, and it takes the lowest
marked position of the rows returned so far once a cycle and multiplies the
erasure locator by (1 + X x), with X = alpha^(n'-1-t). It stops after d-1
factors, like bth_syn, because a word with more erasures fails by rule. The
record it hands bth_hdd carries the same fields that bth_syn would give the
word, except that the locator of a word with more than d-1 erasures is not
the one bth_syn leaves (bth_hdd never reads it). The rows and the factors
overlap, so the record is ready a few cycles after the last row returns
unless more factors than rows are left.

bth_sel waits for the verdict of every RESUME pass with policy 0 or 1 after it
has released the pass's end beat and before any data or outcome beat. With an
ok verdict it drops the pass and sends no data, no outcome and no slot free.
The job therefore neither parks nor changes its context, while the banks that
the pass wrote are left as they are. A failed verdict lets the pass go on as
before, to CORRECTED_SOFT, FAILED, FAILED_PARKED or ABORTED. An aborted RESUME
also waits for its verdict before bth_sel sends ABORTED, because the hard path
may complete the job itself, and every job still completes exactly once. The
write-out rows of such a pass are read only after the verdict.

A RESUME with a read error, or one aborted before its request leaves
bth_ctx_resume, completes from bth_ctx_resume with an outcome beat of its
own. Its new symbols are already in the slot by then, but the job frees its
context, so they are never read. A pass that holds a context and is aborted
leaves its banks partly written, which does no harm because an aborted job
frees its context. The banks are not reset, because a context is
free after reset and a RESUME can only name a context whose last pass wrote
them.


Memories
--------

Every RAM sits behind bth_ram_sp, bth_ram_sp_masked or bth_ram_tp. Arrays of
4,096 bits or less are flops, and larger ones map to IHP SG13G2 SRAM macros
in synthesis and to behavioral models in simulation.

.. list-table::
   :header-rows: 1
   :widths: 16 12 36 14 22

   * - Store
     - Unit
     - Contents
     - Size
     - Implementation
   * - Word store
     - bth_ctx
     - 8 stream slots and 16 context slots of 256 symbols with reliabilities,
       8 symbols a row, 768 rows of 96 bits, written with a bit mask so that
       a RESUME writes only its own lanes
     - 72 kbit
     - three RM_IHPSG13_1P_1024x32 side by side
   * - Context records
     - bth_ctx_resume
     - per context the syndromes, the tail order, the tail reliabilities
       and the reliability sum of its last pass, 256 rows of 41 bits, 16 per
       context
     - 10.25 kbit
     - RM_IHPSG13_1P_256x48, one row per access
   * - Head-root queue
     - bth_sel
     - head roots of every candidate with K and derivative values, 16 per
       candidate, in one region per context and one for passes without a
       context, in two banks of even and odd places so that two roots move
       a cycle
     - 17 x 256 x 32 bits
     - ten RM_IHPSG13_1P_512x32, five a bank
   * - Head-part summaries
     - bth_sel
     - per context and candidate the head-root count, their reliability sum
       and the overflow flag, four candidates a row, 64 rows of 72 bits
     - 4.5 kbit
     - two RM_IHPSG13_1P_64x64 side by side
   * - Starting value bank
     - bth_newt
     - per context T'(tau), the locations, T and sigma of the tail, four
       rows of 256 bits
     - 16 kbit
     - four RM_IHPSG13_1P_64x64 side by side
   * - Body state bank
     - bth_gmd
     - per context the final Lambda, Lambda' and K of both sets in every
       body row, one set of one row per access, 256 rows of 768 bits
     - 192 kbit
     - twelve RM_IHPSG13_1P_256x64 side by side
   * - Pass counts
     - bth_gmd
     - per context the script length and checkpoint count of its last pass
     - 192 bits
     - flops
   * - Step script
     - bth_gmd
     - up to 64 steps of one pass
     - about 1.7 kbit
     - flops
   * - Tail starting row
     - bth_gmd
     - the starting values of the tail, which bth_sel reads for the m = 0
       attempt and the values of the chosen candidate
     - about 1 kbit
     - flops
   * - Soft queue payloads
     - bth_sort_queue
     - header and syndromes of every word that may go to the soft path, and
       the header of every waiting RESUME, 24 rows of 378 bits indexed by the
       word store slot
     - about 9 kbit
     - twelve RM_IHPSG13_2P_64x32 side by side
   * - Candidate table
     - bth_sel
     - one numerator and one denominator per tail lane of every candidate
       with m > 0, four rows a candidate
     - 64 x 128 bits
     - four RM_IHPSG13_2P_64x32 side by side
   * - Job table
     - bth_cmdq
     - 16 job records with profile copies and reorder state
     - about 3.5 kbit
     - flops
   * - Symbol read buffer
     - bth_dma
     - symbols of the input stream, reserved for reads in flight
     - 128 x 8 bits
     - flops
   * - Reliability read buffer
     - bth_dma
     - reliabilities of the input stream, reserved for reads in flight
     - 128 x 4 bits
     - flops
   * - Descriptor read FIFO
     - bth_dma
     - descriptor beats, reserved for reads in flight, each with its queue,
       error and last flags
     - 8 x 68 bits
     - flops

The word store sees one row write per eight input symbols and one row read
per eight output symbols on the hard path, so a single port with a row
assembly register is enough.


Flow control and errors
-----------------------

bth_dma reserves buffer space before it issues a read, so ``RREADY`` never
falls and a stalled datapath never blocks the read channel. It issues a write
only when the write data is ready. A descriptor read error completes that
descriptor with an error status and the queue goes on. A read error on a job's
input or an error on a data write completes the job with an error status, and
the rest of its data is flushed without being written. A malformed descriptor
completes with its reason code and moves no data.

An abort stops fetching on its queue. bth_cmdq completes the queue's fetched
but unissued descriptors as aborted and raises the abort level of the queue's
issued tags. Each place where such a job can wait (word store, bth_hdd, the
soft queue and the soft engine) stops writing its data, a soft pass stops at
its next row boundary and frees any context it holds, and the job still
returns its one completion. The other queues keep running.

A status write error moves the queue to its error state with ``CONS`` at the
failed record. Its remaining jobs drain and free their tags and contexts
without status writes, so no queue can hold tags forever and quiescence stays
reachable.


Reset
-----

Reset is synchronous, so every clock gate is forced open while ``i_rst_n`` is
low and the control of every soft engine sees its reset edges even when a pass
was running. The minimum reset length is 8 cycles. Control state is reset and
nothing relies on initial values. RAM contents are not reset, and every valid
bit that qualifies them is. The Q-Channel leaves reset in its run state.


Power
-----

Power comes from doing less. The soft engines, bth_enc and the second stage
of bth_hdd are idle most of the time. Their registers load only under a valid
enable and the operands of their multiplier arrays are held still when idle.
A soft engine's clock gate opens only while a word waits for it, a pass runs
or one of its outputs waits, and bth_sort reads reliabilities only after a
hard failure, so error-free traffic never wakes the soft path.

Operand isolation adds no cycle of latency. bth_enc drives its shared
multiplier array with a zero scalar except while it builds a generator or
takes a data beat, and its generator, root and extension registers load only
for a job. In the Chien and Forney stage of bth_hdd the locator, evaluator
and erasure registers load only when a word is accepted or scanned. The
Forney operands of a lane load only when that lane finds a root, so the
value multipliers stay still between roots. An error-free word takes the
early exit and is never scanned, and it writes nothing into the soft queue's
payload RAM.

Flop toggles are counted with ``make perf-toggle``, which is described in
the test plan, section Performance. On the hard path with error-free
RS(255,223) traffic the syndrome unit and bth_dma account for most of them,
because every symbol passes through both.

The Q-Channel accepts a quiescence request only when every queue is drained,
the soft queue holds no word, no soft engine runs a pass or counts one, and
no AXI transaction is outstanding. It then gates the core clock, and
otherwise it denies. A RESUME that the hard path has corrected keeps its
soft pass until its engine drops it, so a request during that pass is
denied. Parked contexts keep their contents and their timers stop while the
clock is stopped.


Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Figure
     - Target
     - Plan
   * - Hard throughput, 200 back-to-back RS(255,223), 40-cycle memory
     - >= 0.95 symbols per cycle
     - four-word pipeline (syndromes, Berlekamp-Massey, Chien search and
       output), descriptors and data prefetched across job boundaries
   * - Soft decision, worst-case RS(255,223), soft engine idle
     - <= 1,200 cycles
     - hard decision 120, sort and multipliers 80, erasure decoder 150, tail
       row 70, body 8 rows of 32 cycles (256) plus row changes, values
       and check 130, about 820 in all
   * - Resume with 8 more check symbols
     - <= 300 cycles
     - merge and new syndromes 11, starting values from the bank 9, tail row
       run again 65, body 8 rows of the extra steps 50 to 80, values and
       check about 45, write-out to the first full burst 20, about 250 in
       all. The hard decision runs beside it and takes about 190 cycles
       after the hard request (erasures from the slot about 35,
       Berlekamp-Massey 66, Chien search 68, first full burst 16)
   * - Soft passes at full rate
     - one word in five
     - one pass at a time, about 700 cycles per pass, and a queued word adds
       the passes ahead of it
   * - Soft path rate with two engines, 100 back-to-back RS(255,223) at the
       use-case-1 channel point, policy 2
     - >= 0.95 symbols per cycle, the one-engine rate reported beside it
     - two passes at once. The input stream brings a word about every 257
       cycles and one engine takes a worst-case pass about every 437, so
       the rate of two engines is at most about 1.7 times that of one
   * - Second of two words that fail hard together, two engines idle
     - <= 900 cycles
     - the second word runs on the other engine by the rule of fewer passes
   * - Flop toggles on error-free traffic
     - <= 20% of the all-soft reference
     - early exit, soft engine gated, operand isolation
   * - Clock
     - 64 MHz, slow corner of IHP SG13G2
     - the longest path is one tail step (search, multiply, add, select)

The hard pipeline keeps one symbol per cycle only while n exceeds the
Berlekamp-Massey stage of about 2(d-1) cycles plus its overhead. The rate
for short codes is given as a rule in the interface specification, section
Performance.


Later work
----------

The symbol width, maximum length and lane count are package parameters, so
GF(2^10) codes up to 1,023 symbols change tables and sizes but not structure.
The context banks of a two-engine build are to be shared or built from
half-width macros (see Soft engines). Symbol interleaving, Chase flipping and
reliability output are not part of this release.
