Design review
=============

The microarchitecture was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second review of the plan found R12
to R17, and the protocol models found R18 and R19. A review of the revised
plan found R20 to R24, and a review of the revised design, worked from its
documents and models, found R25 to R35. The formal proofs of the ordering
unit found R36 and R37, a top-level test found R38, and a review of the
give-back of waiting queues found R39 to R47. A review of the plan's
release revision found R48 to R53, the model of triggered posts and outstanding
counts found R54, and a review of the design of every wait that holds only its
own queue, worked from its documents and models, found R55 to R68. The plan's
review of the post and release path revision found R69 to R73, a review of
its design, worked from its documents, found R74 to R77, its model found R78
and R79, and a review of the array table found R80 to R85. A review of the
write response rule, worked from its documents, found R86 to R88. A review
of the retirement stream, worked from its documents, found R89 to R95, and an
assertion added with that stream found R96. Each row gives the failing case, its severity, the fix or
the reason for none, and the test or run that covers it. A row that says "not
yet covered" names the test that will cover it, and that test is listed in the
known issues until it exists.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A fetching atomic's response retires its bytes, so the operation and a
       following quiet complete before the fetched value is written locally.
       Software reads a stale result, and a result-write error is lost or
       counted twice.
     - data corruption
     - For fetching atomics only the result write's response retires the
       bytes.
     - ``trk_local_small`` (fetched-value write retires the bytes, write
       error fails once), ``atomic_single``
   * - R2
     - Sustained fetch-adds keep a line busy with write-throughs, and a put or
       get-data write to that line asks for the interlock lock, which is never
       granted. The response path stalls and the node hangs.
     - hang
     - A pending lock holds new operations to overlapping lines, so the grant
       comes within one write-through latency.
     - ``atomic_fill_put_race``, ``atomic_cas_evict`` and the atomic-unit
       lock tests (``trm_atomic_pipe_lock_*``), where fetch-adds keep
       arriving on the locked line
   * - R3
     - A triggered post walks a list while releases on the same counter free
       its chosen predecessor, so the node is linked into a dead slot. A post
       at an equal threshold during a release run overtakes listed
       operations.
     - hang, data corruption
     - One walk per counter, whose releases wait during it, and the head is
       checked again after linking. A post is released at once only if
       nothing listed is at or below the count.
     - ``trm_counter_triggered``, ``trm_counter_triggered_small`` (posts out
       of order racing updates, equal thresholds during a release run)
   * - R4
     - Released operations fill the release queue and their queue's command
       buffer share while that queue's head is a post that the full release
       queue cannot take.
     - hang
     - Releases enter the issue pipeline through their own input and wait for
       fences without holding their queue. Posts go to the counter unit on
       credit.
     - ``release_backlog`` (52 posts released at once into one queue whose
       next command is a post with a passed threshold, with counter commands
       behind them)
   * - R5
     - The held last segment of a put-with-signal has its source data read
       ahead, blocks the in-order put-data region for a round trip, and is
       never released after a failure. A poisoned or failed last segment still
       writes the signal.
     - hang, performance, data corruption
     - No reads for the held segment until the tracker hands it back. A failed
       operation never sends it. The target skips the signal on poison or
       write error.
     - ``put_signal`` (signal after every data write, poisoned segment, held
       segment when the destination fails), ``trk_handback_fail_small``,
       ``trm_initiator_handback_stall``
   * - R6
     - The failure sweep completes a get whose local writes are in flight. The
       tag is reused, the old write responses retire bytes of the new
       operation, and old data lands in a reused buffer.
     - data corruption
     - The sweep marks entries failed, drops unissued bursts, and completes
       each only after its issued local writes respond. Host write tags carry
       the generation.
     - ``trk_sweep_local_small`` (sweep with local writes outstanding),
       ``dest_failure_many``
   * - R7
     - A failure notice pulses while the tracker is gated or in reset, the map
       bit is never set, and later puts to the dead node hang.
     - hang
     - The notice is a valid/ready stream held until accepted. Software can
       set map bits after a reset.
     - ``fail_notice_gated`` (failure notice to a gated tracker, reset and
       re-marking)
   * - R8
     - An event queue below its threshold arms its holdoff timer, the event
       unit is gated, and the interrupt never fires.
     - hang
     - A unit with an armed timer is not idle.
     - ``holdoff_idle`` (two events under a threshold of four, then silence)
   * - R9
     - Put, fence, put on an idle engine. The initiator is gated during the
       round trip and the wake-up adds a cycle, so the post-fence packet leaves
       in the seventh cycle.
     - requirement missed
     - The initiator is held awake while a parking slot is occupied, and
       parking slots are flops.
     - ``fence_latency`` (6 cycles with clock gating on), ``trm_initiator_idle_latency``
   * - R10
     - Command fetch was in no budget. With one fetch per queue the inline-put
       rate is at most 0.16 per cycle.
     - requirement missed
     - Up to four fetch reads per queue, 16 commands per queue, and reorder
       and tag shares per client.
     - ``inline_put_rate``, ``put_beat_fill``
   * - R11
     - Destination counts with increment and decrement on one 1R1W port limit
       issue to 0.5 per cycle and lose updates to one entry.
     - performance, hang
     - Issued and retired numbers on separate 1R1W copies, fenced bits in
       flops.
     - ``ord_rate_one_queue_small`` and the other ordering-unit tests, which
       count issue and completion on one entry in one cycle, and
       ``inline_put_rate``
   * - R12
     - Many two-segment puts-with-signal are outstanding to a node whose
       response slots are full. The tracker's handback of last segments
       stalls on the initiator's staging, so the tracker stops draining
       responses, and neither node's channels move again.
     - hang
     - The tracker keeps a queue of ready tags as deep as the tag count and
       the held segment's descriptor in the entry, so response handling only
       writes that queue and never waits for the initiator.
     - ``trk_handback_stall_small``, ``trk_handback_stall_full`` (work
       output stalled while responses keep arriving)
   * - R13
     - Software invalidates the atomic cache and then stores a word. An
       atomic on a neighbouring word refills the line in between, and the
       next atomic on the stored word returns the old value.
     - data corruption
     - Software invalidates after its store and before atomics on the word
       resume. The invalidation reports done only when earlier fills and
       write-throughs have drained and every line is invalid.
     - ``trm_atomic_pipe_invalidate_small`` (invalidation after a processor
       store)
   * - R14
     - A queue holds a triggered put whose threshold has passed, then a quiet.
       The quiet finds the queue count at zero and completes before the
       released put is sent, so its source buffer is reused too early. A
       fence misses it in the same way.
     - data corruption
     - A fence or quiet waits until every earlier post of its queue is stored
       or released. A released operation counts as issued from its release,
       and fences wait for parked operations.
     - ``triggered_quiet`` (triggered put with a passed threshold, then a
       quiet, and then a fence)
   * - R15
     - A counter add makes four listed operations due and a counter set
       follows at once. The set lowers the count before the next heads are
       checked, so three due operations stay in the list.
     - hang
     - The release queue holds as many entries as there are trigger slots, so
       moving due heads never waits. A set, and later updates to that counter,
       apply only after its due heads have moved.
     - ``trm_counter_triggered``, ``trm_counter_triggered_small`` (one add
       crossing 48 thresholds, add then set)
   * - R16
     - A short reset in mid-packet leaves the transport holding beat 20 of a
       put, which the target then parses as a header. Acknowledgements of
       pre-reset puts match new tags, because tags restart at reset.
     - data corruption
     - The transport resets its engine-side streams with the engine and drops
       partial packets and every packet of the previous session before the
       engine accepts traffic.
     - ``reset_mid_packet``, ``reset_mid_traffic``
   * - R17
     - Four fetch-adds have write-throughs outstanding when the first returns
       SLVERR. Invalidating the line at once lets a refill read memory before
       the later write-throughs land, so fetched values repeat and updates
       are lost.
     - data corruption
     - On a fill or write-through error, new operations to the line wait
       until those in flight and all its write-throughs finish, and only then
       is the line invalidated. Software invalidation follows the same rule.
     - ``trm_atomic_pipe_wt_error_burst_small``, ``trm_atomic_pipe_errors_*``
   * - R18
     - The counter unit releases a triggered put whose threshold has passed
       and answers its post at once. A fence behind it finds nothing
       unanswered or parked and lets a later put to the same node land first.
       Found by the protocol model.
     - data corruption
     - A post released at once is answered only when the front end takes its
       release, so it enters the issue pipeline ahead of the fence.
     - ``fence_release_race``, ``trm_counter_triggered``,
       ``trm_frontend_small``
   * - R19
     - A put asks for the interlock on a line whose fill is in flight. The
       line is not yet valid, so the grant invalidates nothing, and the fill
       then installs data older than the put. Found by the pipeline model.
     - data corruption
     - The grant waits until no fill of a covered line is in flight, and the
       line is invalidated with the others.
     - ``atomic_fill_put_race`` and the atomic-unit lock tests
   * - R20
     - Queue Q issues put A to a fenced destination, then counter add C. C is
       applied at once, A then finds no parking slot, Q rewinds to A, and C
       is applied again on replay. A released triggered operation in flight
       is dropped with Q's commands, and a command still in the front end
       passes the replayed A.
     - data corruption
     - A ring command takes effect only in the ordering unit's decision stage,
       and the front end frees its slot only when that stage reports it
       taken. Counter commands and posts leave the front end only after every
       earlier command of their queue is taken. Ring commands carry a replay
       epoch and stale ones are dropped. Releases come on their own stream
       and are never dropped.
     - ``replay_no_slot``, ``replay_many_blocks``,
       ``replay_release_blocked``, ``replay_quiet_disable``,
       ``trm_frontend_small`` and ``trm_frontend_full`` (block and replay),
       ``ord_random_small``, ``ord_released_small``, the replay switches of
       the fence model
   * - R21
     - Sixteen queues run put, fence, put with full rings, their post-fence
       puts fill the parking slots and each keeps its commands, so the
       command buffer is full and other queues cannot fetch for a round trip
       at every fence. A release to a fenced destination stalls the shared
       issue pipeline.
     - performance, starvation
     - A queue with no free parking slot is blocked and replayed instead of
       stopping the pipeline, and releases wait in slots kept for them. A
       waiting queue gives back its command slots and fetches nothing until
       it goes on, keeping at most its head while fewer than a quarter of the
       slots are in use (see R28).
     - ``ord_rate_beside_blocked_small``, ``ord_rate_beside_blocked_full``
       (issue rate of other queues within 10%), ``replay_fenced_rate`` (200
       fenced queues beside 50 streaming ones, streaming rate 99.1% of its
       rate alone)
   * - R22
     - A parked put's read-ahead reads are in flight when its destination
       fails. The put fails and frees its buffer space, another parked put
       takes the space, and the late beats of the first land in it and are
       sent to the wrong destination without poison.
     - data corruption
     - The tracker offers a drop for every put that ends without work. A
       read-ahead slot that is dropped, or matched by a stale tag, is
       discarded and freed only once every beat read for it has arrived, and
       its data is never sent. A released slot is never discarded.
     - ``trm_initiator_ahead_drop`` (drops with 400-cycle reads out, then a
       new read-ahead into the freed space), ``trm_initiator_ahead_reuse``,
       ``trm_initiator_ahead_random``, ``replay_readahead_failure``
   * - R23
     - The tracker holds a write ticket for a get-data burst that the
       failure sweep then drops. The ticket is never returned, its bucket
       stays non-zero, and every later fill that hashes to it waits for ever,
       so the fill slots run out and the target stops.
     - hang
     - Every grant is returned exactly once, at the write response or, for a
       dropped burst, as soon as it is granted. A request is never withdrawn.
       Both writers check that grants held equal bursts waiting, in flight or
       returning.
     - ``trk_sweep_local_small``, ``trk_sweep_lock_delay_small``,
       ``ticket_failed_gets``, the ticket run of the pipeline model
   * - R24
     - A hot block receives a put every 150 cycles and each ticket lives 400
       cycles, so its bucket never reaches zero. An atomic to another block of
       the same bucket misses, and its fill waits for as long as the stream
       lasts.
     - starvation
     - Every fill between allocation and issue closes its bucket, and new
       bursts that hash to it take a lock on their own block until the fill
       issues.
     - ``trm_atomic_pipe_collision_small``, ``trm_atomic_pipe_collision_full``,
       ``trm_atomic_pipe_collision_many_full``, the ticket proof of
       ``make formal``
   * - R25
     - A parked triggered put T is released, and a fence of its queue
       executes in the two cycles before the delayed clear of the entry's
       fenced bit. The clear wipes the bit that the fence set, and a later
       put to the same node lands before T.
     - data corruption
     - A fence of the queue in the release cycle or the next cancels the
       delayed clear, and a fence in the clear cycle sets the bit after it.
     - ``ord_release_fence_small``, ``ord_release_fence_small_seed2``
   * - R26
     - A triggered put T waits in a kept slot behind a fence, and a second
       fence of its queue sets no bit for T, so a later put to the same node
       can be released together with T and land first.
     - data corruption
     - A parked operation is counted in its entry and queue when it parks,
       so a later fence sets the entry's bit and later puts wait for T. The
       specification states it.
     - ``ord_random_small`` and the other ordering random tests, with the
       assertion that nothing passes a fence
   * - R27
     - The resume and report outputs of the ordering unit have no ready. A
       front end that has gone idle while a queue waits misses the resume,
       and the queue stays paused.
     - hang
     - The front end is not idle while any queue is parked, blocked or has
       its disabled event unreported.
     - ``trm_frontend_small`` (idle check while a queue waits for a report or
       a resume)
   * - R28
     - A waiting queue keeps the sixteen commands it already holds, so
       sixteen fenced queues fill the command buffer and other queues starve
       for a round trip.
     - performance, starvation
     - The consumer index counts commands taken, so a ring slot is rewritten
       only after its command took effect. A waiting queue gives back every
       command slot beyond its head in one splice, and its head too unless
       fewer than a quarter of the slots are in use, rewinds its fetch index
       and reads the commands again when it goes on. Reads in flight at the
       give-back are counted and their data dropped. A queue in the error
       state keeps its commands. Found again by the fence model with the
       stale-data and consumer-index switches.
     - ``replay_fenced_rate``, ``trm_frontend_small``, ``_seed2`` and
       ``_full`` (random give-backs with reads in flight, a head blocked
       three times with ``CONSUMER`` read while it waits and the ring
       wrapped over passed slots), ``mixed_random_1`` to ``_3``, the
       ``STALE_FETCH_DROPPED`` and ``CONSUMER_COUNTS_TAKEN`` switches of the
       fence model
   * - R29
     - Four releases parked behind one queue's fence fill the kept slots, so
       every other queue's releases wait a round trip, and a post whose
       threshold has passed does not issue at once.
     - performance, requirement missed
     - A release takes a free ring slot when the kept slots are full and at
       least two ring slots are free. The release stream still waits when
       neither can be had. Listed in the known issues.
     - ``replay_release_blocked``, ``ord_released_small``
   * - R30
     - A put-with-signal of one segment is read ahead while it waits for a
       fence. Its segment is both read ahead and handed back by the tracker,
       so it is sent twice and the signal is added twice, or the slot stays
       taken until its tag is reused.
     - data corruption
     - Only the first packet of a put is read ahead. A put with signal of
       one segment is read ahead whole with its signal and sent once, and
       the held last segment of a longer one is never read ahead. The
       interface states it.
     - ``trm_initiator_ahead_random`` (one-segment puts with signal read
       ahead and sent once)
   * - R31
     - A triggered put released while a quiet of its queue waits reads its
       source at once, although the specification said that nothing after a
       quiet reads its source before the quiet completes.
     - requirement missed against the specification
     - The rule is narrowed to ring commands. A released triggered operation
       may read its source at once.
     - specification change, ``triggered_quiet``
   * - R32
     - A lock on a block whose fill waits to issue either waits for that fill
       while the fill waits for the lock, or is granted at once, so a stream
       of writes to the block starves the fill and every fill behind it.
     - hang, starvation
     - A filling line is busy, so a lock requested after the fill waits for
       the fill to return, and the fill waits only for locks granted before
       it.
     - ``trm_atomic_pipe_same_block_stream_full``, the ticket run of the
       pipeline model
   * - R33
     - Fills issue in order from one register and only that fill closes its
       bucket, so the k-th waiting fill can wait k write latencies.
     - performance
     - Every waiting fill closes its bucket, so each fill waits at most
       about one write latency from its allocation. Fills still issue in
       order, so a fill whose bucket is empty can wait behind an older one.
     - ``trm_atomic_pipe_collision_many_full`` (eight fills behind eight
       colliding put streams, each issued within 402 cycles of its miss)
   * - R34
     - A released read-ahead slot that is not yet whole takes the request
       output at a packet boundary, while the beats it waits for come only
       after packets that need that output.
     - hang
     - A released slot takes the output only when it is whole.
     - ``trm_initiator_ahead_random``, ``trm_initiator_ahead_drop``
   * - R35
     - A released read-ahead slot is discarded after its tag is reused and
       freed, another parked put reads ahead into it, and the stale entry of
       the released queue sends that put's first packet before its fence
       clears.
     - data corruption
     - A released slot is never discarded. It is sent, and a later notice or
       work item with the same tag waits for another slot.
     - ``trm_initiator_ahead_reuse`` (tag reuse while a released put's first
       packet waits)
   * - R36
     - A quiet parks behind a released operation while a failed put of its
       queue waits in the completion merge, and the drained quiet is merged
       first, so its counter update comes before the put's. Found by the
       ordering unit's formal proof of quiet order.
     - ordering
     - The merge takes the decision stage's own completions before a
       drained quiet or fence, and the decision stage adds none while one
       waits.
     - ``make formal`` task ``quiet_order`` of the ordering unit, and the
       ordering unit testbench's check that a quiet is reported after earlier
       failed operations of its queue
   * - R37
     - A release to a destination that the full table never tracked is taken
       after a fence of its queue has parked on the overflowed table, finds a
       free entry with no fenced bit and lands before an earlier put to that
       destination. Found by the ordering unit's formal proof of overflow.
     - data corruption
     - Released operations wait at their input while any fence is in the
       decision stage or parked on an overflowed table. Releases of other
       queues wait too, which the known issues list.
     - ``make formal`` task ``overflow`` of the ordering unit
   * - R38
     - A fetch error stops a queue while its earlier puts are in flight, and
       the queue error event is written and the queue reads error with
       ``STATUS`` bit 8 clear before those puts complete.
     - ordering
     - The queue error event waits in the decision stage for the queue's
       whole count, as the disabled event does, and the front end counts it
       as buffered until it is taken.
     - ``trm_frontend_small`` and ``_full`` (error events blocked at random),
       the ordering unit tests (queue events reported after every earlier
       completion of their queue)
   * - R39
     - The give-back leaves open in which order the taken report of a parked
       command and the rewind of the fetch index apply, which slots a partly
       landed stale read returns, how a read sent in the cycle of the
       give-back, a counter command leaving in it and a read error on stale
       data are treated, and whether stale reads count in the caps.
     - spec gap (a command run twice)
     - The race table of the give-back states each case. The fetch index is
       set a cycle after the report, from the consumer index that already
       counts the taken command. Every read committed before the give-back is
       stale, and each stale beat returns only its own reservation.
     - ``trm_frontend_small`` and ``_full`` (random give-backs with reads in
       flight, a head blocked three times with reads of 60 to 120 cycles)
   * - R40
     - A queue is disabled and enabled again while stale reads of its old
       ring are still in flight, and their data lands as commands of the new
       ring.
     - spec gap (data corruption)
     - A queue reads disabled only once it holds nothing, and stale reads
       count as held until they land, so none is in flight at the next
       enable. The epochs are never reset by an enable.
     - ``trm_frontend_small`` and ``_full`` (disable under traffic with
       give-backs)
   * - R41
     - The document leaves open whether a parked quiet or fence on an
       overflowed table waits for the whole count at its decision or for the
       live count, which a release counted meanwhile raises.
     - spec gap
     - The parked wait is raised by every operation counted in its queue
       while it waits, as the blocked wait is. The microarchitecture states
       it.
     - ``ord_quiet_small``, ``ord_released_small``
   * - R42
     - A queue whose oldest command is a post that finds no free trigger
       slot, or a fence or quiet held for unanswered posts, waits in the
       front end and keeps its 16 commands, and sixteen such queues fill the
       command buffer while the counter command path is held.
     - hang
     - Not fixed. Posts need trigger-slot credits in the front end, and a
       queue held there needs to give back its commands as a parked queue
       does. Listed in the known issues.
     - ``trigger_slots_full`` (fails, listed in the known issues)
   * - R43
     - A triggered operation stored in a counter's list when its queue is
       disabled completes after the disabled event, against the consumer
       index rule, and counts in the queue once it is enabled again.
     - spec gap
     - Not fixed. The specification does not yet say whether a disable
       waits for, cancels or leaves stored triggered operations. Listed in
       the known issues.
     - none
   * - R44
     - Kept heads are decided by the slots in use at the give-back, so under
       light load up to 64 are kept for as long as their queues wait, and
       under load none is, and a blocked command is read again after its
       wait (about one host read).
     - performance
     - Not fixed. A kept head could be given back when the free slots run
       out, against a fixed budget. Listed in the known issues.
     - ``replay_fenced_rate`` measures 99.1% of the streaming rate with 200
       fenced queues
   * - R45
     - The disable section still says that a command blocking its queue
       completes as cancelled, but a blocked command that was given back is
       never read again, and the model reads a blocked disabled queue again
       at once where the design waits for its resume.
     - spec gap
     - The specification now says that a command blocking its queue is
       cancelled only while it is still buffered, and that the disabled
       event's ring index is the final consumer index. The model difference
       is stated in the model notes, not changed.
     - none
   * - R46
     - A queue in the error state that waits keeps all its commands for the
       length of its wait.
     - performance
     - Not fixed. Its commands after the failed one could be given back.
       Listed in the known issues.
     - none
   * - R47
     - A refetch from a consumer index near the ring end could read past it
       when the ring base is not 256-byte aligned.
     - spec gap
     - A fetch read also ends at the ring end, as it did before. The
       microarchitecture states it.
     - ``trm_frontend_small`` and ``_full`` (every read is checked against
       the ring end)
   * - R48
     - Sixteen queues each post 65 triggered puts on their own counter,
       each followed by the counter add that fires them. After 1,024 posts
       every queue's 65th post finds no trigger slot and waits, every add
       sits behind its own queue's wait, and every queue hangs.
     - deadlock
     - A post takes a trigger slot credit in the ordering unit's decision
       stage. With none left it completes at once with ``NO_TRIGGER_SLOT``,
       its failure count and an error event, and its queue goes on.
     - ``trigger_slots_exhaust`` (full size), ``trigger_slots_full``,
       ``ord_posts_no_slot_small``, post model switch
       ``POST_FAILS_WITHOUT_SLOT``
   * - R49
     - Queue Q posts P, whose threshold has passed, then quiet W. P's
       release reaches the ordering unit after W, so W waits for it while
       it waits behind W, or W completes before P lands. With a fence and a
       put to P's node instead, the put can issue before P.
     - deadlock, ordering violation
     - Every post is answered to the ordering unit, which always takes
       answers. A release at once takes its post's place and joins the
       count current at the post. A fence, quiet or queue event waits, as a
       blocked queue does, until every earlier post of its queue is
       answered.
     - ``post_answer_quiet``, ``post_answer_fence``, ``ord_posts_small``,
       post model switches ``WAIT_FOR_ANSWERS`` and
       ``RELEASE_ANSWERS_POST``
   * - R50
     - A queue with posts stored in counters' lists is disabled. The posts
       keep their slots, repeated teardowns leak every slot, and a post
       released later completes on the counter and event queue of a new
       owner.
     - hang, data corruption
     - A disable sweeps the trigger slots. Every slot of the queue is
       unlinked from its counter's list through its previous link, moved to
       the queue's released list and completed once as cancelled, and the
       disabled report waits for the sweep.
     - ``disable_sweep_posts``, ``disable_own_walk``,
       ``disable_other_walk``
   * - R51
     - Four initiators fetch-add one word with 400-cycle write responses,
       so the line always has about 200 write-throughs open. An
       invalidation that waits for the atomics present at the request drops
       the line under open writes, and one that waits for the line to go
       idle never ends.
     - data corruption, hang
     - The request marks every line that holds data or has a fill issued.
       New atomics to a marked line wait as behind a fill, and each marked
       line is invalidated once its write-throughs are answered. The end is
       bounded by the longest write-through or fill plus 32 cycles.
     - ``invalidate_under_fetch_add`` (full size),
       ``trm_atomic_pipe_invalidate_*``, atomic model switches ``MARK_*``
       and ``REQUEST_WHILE_PENDING_MARKS``
   * - R52
     - Sixty-four queues wait on fences or sit in the error state, each
       keeping command slots, so the buffer is held and the other queues
       cannot fetch.
     - starvation
     - Every wait gives back its queue's commands. Kept heads come from a
       shared allowance of a quarter of the buffer, first come, and are
       taken back while fewer than four slots are free. Queues in the error
       state or disabled keep nothing.
     - ``error_and_fenced_queues_rate`` (full size, 105.6% of the rate
       alone), ``trm_frontend_small`` and ``_full``
   * - R53
     - The arrays need more macros than the power rule allows, and banked
       destination tables read all 16 node IDs on every put.
     - target missed
     - Not fixed in this revision. The arrays keep their organization, and
       idle power is listed in the known issues.
     - none yet (``make synth``, ``make power``)
   * - R54
     - Queue 0's post A is stored and its add starts a release run. Queue
       1's post C waits at the counter unit for the run and fills the
       counter command path, and its post D waits in the decision stage,
       which then takes no list release, so the run never ends.
     - deadlock
     - A counter command or post enters the decision stage only with room
       kept in front of the counter unit, and releases and answers pass one
       that waits at the input.
     - ``release_run_counter_path_full``, post model switch
       ``RELEASES_PASS_HELD_INPUT``
   * - R55
     - A quiet blocks and switches counts, a released get joins the new
       count, and the queue is disabled, so the quiet is never read again.
       When the old count drains, the disabled event finds the drained-wait
       flag set and is taken while the get is in flight.
     - ordering violation
     - The drained-wait flag records whether an event set it, and an event
       uses only an event's flag.
     - not yet covered: no test reaches a disable that gives back a blocked
       quiet never read again (listed in the known issues)
   * - R56
     - A kept head is taken back in the cycle after its queue's resume,
       while it is on its way to the decision stage, so it takes effect and
       is read again from the ring.
     - data corruption
     - None needed. The resume takes effect through a register, so the
       queue is not offered in the pick cycle, and the give-back queue is
       kept out of the arbiter in the give-back cycle. Assertions check
       both.
     - ``trm_frontend_small_seed2`` (a take-back meets its queue's resume),
       assertions ``DropNothingSent_A`` and ``GivebackNotChosen_A``
   * - R57
     - A drained quiet or fence is merged only when the tracker offers no
       completion, so a stream of other queues' completions delays it
       without bound, and meanwhile every command that completes at once
       waits.
     - starvation
     - A drained wait goes ahead of tracker completions once the completion
       queue is empty, and the tracker waits for it.
     - ``ord_quiet_stream_*``, ``ord_quiet_pairs_small``,
       ``ord_fence_stream_*`` (bound of 4 cycles)
   * - R58
     - A release parks behind a fence in the old count, a quiet switches,
       and the release leaves with the queue's current select, so the old
       count never drains.
     - hang (spec gap)
     - Every parking slot keeps the select its operation joined, and the
       release register sends that one. The microarchitecture states it.
     - ``ord_park_switch_small``
   * - R59
     - Releases waiting for one queue's drain fill the release slots,
       releases at once of a second queue fill the answer buffer, and a
       post of any queue then stops the decision stage's input for the
       length of the drain.
     - starvation
     - The answer buffer and the shared limit of open posts are gone.
       Released operations wait in their trigger slots in a list per queue,
       and a release that cannot park is handed back to its queue's list.
     - ``fence_overflow_many_releases``, ``passed_posts_fenced_rate``
       (fails, listed in the known issues)
   * - R60
     - A post that waits for a walk on its counter holds the counter
       commands of every queue, and then every ring command, for up to
       about a thousand cycles, and one queue can repeat it.
     - starvation
     - Walks run beside the update pipeline, and a post that finds no post
       room is not taken, so only its queue waits.
     - ``walk_bound_full`` (full size), ``post_room_fairness``
   * - R61
     - The disable sweep is not built, and a sweep alone would miss a
       release that has left the counter unit and waits at the front end
       when its queue is disabled.
     - hang, data corruption
     - The sweep as in R50, and a release of a disabling queue that reaches
       the decision stage completes there as cancelled.
     - ``disable_sweep_posts``, ``disable_own_walk``, released list model
       switch ``RELEASES_CANCELLED_AT_DECISION``
   * - R62
     - The last answer of a queue's posts arrives in the cycle of the
       fence's decision. A ready mark built on the falling count would
       never resume the queue.
     - spec gap
     - The ready mark is a level, and an answer in the fence's own cycle
       marks the queue ready at once. The notes state it.
     - cover point ``ReadyInBlockCycle_C`` only, no directed test
   * - R63
     - The second outstanding count crosses a column boundary of each count
       array and adds six register-file macros.
     - performance (power)
     - Not fixed. The known issues give the flop alternative.
     - none
   * - R64
     - The documents disagree on when a marked line is invalidated, do not
       define its work count, and do not name where the invalidation bound
       is measured.
     - spec gap
     - The interface states once that a marked line is invalidated after
       every write-through is answered, and the bound is measured at the
       atomic unit's ports.
     - ``trm_atomic_pipe_invalidate_stream_*``, ``_twice_full``,
       ``_held_*``
   * - R65
     - Sixteen queues that start to wait together leave 64 stale reads that
       hold the front end's fetch read limit for one host read latency.
     - performance
     - Not fixed. Listed in the known issues.
     - none
   * - R66
     - Two posts with equal thresholds: the later one is released at once
       and takes effect before the earlier one's list release, so a fence
       between them orders only the later one.
     - ordering violation
     - Not fixed. The specification now says that posting order of equal
       thresholds holds where releases leave the counter unit. Listed in
       the known issues.
     - none
   * - R67
     - A post-fence put behind a fence on a full destination table leaves
       about 12 cycles after the last acknowledgement, or one host read
       later if its queue kept no head.
     - target missed (spec gap)
     - Not fixed. Listed in the known issues against the 6-cycle figure,
       which ``fence_latency`` measures with a table that has room.
     - none
   * - R68
     - When a post must fail for lack of a trigger slot cannot be seen at
       the ports, so a test of the 1,024th post passes or fails on timing.
     - spec gap
     - The ordering unit's ``TRIGGER_FREE`` register gives the free slot
       count.
     - not yet covered: no test reads ``TRIGGER_FREE``
   * - R69
     - Queue Q has a put to D outstanding and a fence on D. Q posts P to D
       past its threshold, P is released at once, parks and stops counting
       as open. A later fence finds no open post and orders only the first
       put, so a put after it can land before P, and a quiet in its place
       completes before P leaves the engine.
     - ordering violation
     - A post released at once stays open until its release leaves the
       ordering unit. A list release takes its place when it leaves, and a
       parked one waits for its destination's count to drain.
     - ``post_place_fence``, ``post_place_quiet``, released list model
       switch ``AT_ONCE_OPEN_UNTIL_LEAVES``
   * - R70
     - A queue waiting on a fence to a slow node keeps posting thresholds
       that have passed. Its releases at once hold shared open-post room, so
       other queues' posts are refused and wait for that fence.
     - starvation
     - Open posts are counted per queue and gate only that queue's fences,
       quiets and queue events. No shared room is held past a post's
       answer, and a released post holds only its trigger slot.
     - ``ord_post_room_small``, ``passed_posts_fenced_rate`` (fails at
       79.6% against 90%, listed in the known issues)
   * - R71
     - A post of Q is in the walker when Q is disabled, so a sweep passes its
       slot and the post is linked later from a torn-down ring. A sweep that
       unlinks a node a walk has read leaves the walked post hanging.
     - data corruption, lost operation
     - The sweep starts once every post of the queue is answered, and a slot
       of a counter with a walk in progress is unlinked after the walk has
       written its links.
     - ``disable_own_walk``, ``disable_other_walk``, ``disable_sweep_posts``,
       released list model switches ``SWEEP_WAITS_FOR_ANSWERS`` and
       ``SWEEP_WAITS_FOR_WALK``
   * - R72
     - A counter holds 600 posts and another queue posts into the middle of
       its list about once per walk, so each walk freezes its releases and
       due operations wait without bound. Traffic on other counters can
       stop a walk.
     - starvation
     - The due chain runs to its end before another walk of the counter,
       walk steps have a fixed share of the threshold port, and the
       specification states the walk bound (2 cycles per node plus 16).
     - ``walk_bound_full`` (full size), counter unit walk tests, released
       list model switches ``WALK_HOLDS_RELEASES`` and
       ``DUE_CHAIN_BEFORE_WALK``
   * - R73
     - Two releases of one queue are in flight. The first must wait and is
       handed back, the second is taken or handed back ahead of it, so
       release order is lost, and the second can take a second kept
       parking slot.
     - ordering claim wrong, slot cap broken
     - Releases of one queue may leave in another order. The decision stage
       parks at most one release per queue and hands back the rest.
     - ``release_order_free``, ``ord_release_handback_small`` and
       ``_full``, top-level assertion of one kept slot per queue
   * - R74
     - A list release parks behind a fence on node N of a queue that keeps
       streaming puts to N. Parked uncounted, it waits for N's count to reach
       zero, which the stream never lets happen, and it holds the entry's
       fenced bit, so every later put of the queue to N waits a round trip.
     - starvation
     - A list release that must wait for a fence takes its place when it
       parks: it is counted into its entry and the current count with its
       tag and waits on its own arming count, as a parked ring command does.
     - ``ord_release_stream_small``; ``fenced_release_stream_recovers``
       still fails at the top level, cause not traced (listed in the known
       issues)
   * - R75
     - One queue's posts into the middle of long lists hold all eight
       post-room credits. Each returned credit resumes every waiting queue,
       and the round-robin pick always reaches that queue first, so another
       queue's constant-time posts and every command behind them wait
       without bound.
     - starvation
     - A returned credit goes to one room-waiting queue in round-robin order
       and is kept for it until its head is decided. One queue holds at most
       four unanswered posts, and the buffer in front of the counter unit
       keeps a post place for every kept credit.
     - ``post_room_fairness``, ``ord_post_fair_small``
   * - R76
     - The disable sweep reaches a slot whose counter is in a release run.
       The run releases the slot, then the sweep unlinks it through stale
       links and appends it again as cancelled, so it completes twice and
       the sweep never ends.
     - data corruption, hang
     - None needed. The sweep reads the slot's state again when its lock of
       the counter is granted and skips a slot that has left the list, and
       a lock that meets a busy counter is refused and tried again. An
       assertion checks that a slot is unlinked only from a counter's list.
     - counter unit test ``case_sweep_run`` (both races seen), assertion
       ``UnlinkFromOwnList_A``
   * - R77
     - The counter unit's queues of due counters and free slots take eight
       register-file macros each, for arrays that fit in flops.
     - performance (power)
     - Both are held in flops with load enables, which takes the counter
       unit from 200 to 184 macros.
     - ``make synth-trm_counter`` (184 macros)
   * - R78
     - A list release parked in a kept slot is in no count, no open post and
       no stream when its queue is disabled, so it issues after the queue's
       disabled event.
     - ordering violation
     - The disabled report also waits for every parked release of the
       queue.
     - ``disable_parked_release``, released list model switch
       ``REPORT_WAITS_FOR_PARKED``
   * - R79
     - Posts waiting for the walker are not yet in their counter's list, so
       a later post with the same threshold is released at once and
       overtakes them.
     - ordering violation
     - None needed in the design. A counter becomes busy when its post is
       handed to the walker, and a later post of that counter is held
       behind it unless its threshold lies outside the list.
     - ``walker_equal_threshold_order``, counter unit test
       ``case_walker_order``, released list model switch
       ``WALKER_KEEPS_POSTING_ORDER``
   * - R80
     - The command buffer as a pseudo-two-port array fills rows from a list
       of freed slots, so the two commands of a row rarely arrive together,
       and each lone half costs a row read and write, 1.44 accesses per
       cycle against 1 at the inline-put rate.
     - target missed (array table)
     - Not built. The front end's command buffer keeps its register files.
       Before it moves, a fetch must take whole rows of its queue.
     - none yet (``inline_put_rate`` once the buffer moves)
   * - R81
     - The outstanding counts banked by queue bits put one queue's issue and
       completion read-modify-writes in one bank, 4 accesses per operation.
     - target missed (array table)
     - Not built. The ordering unit's counts keep their separate issue and
       completion copies, and the table must keep them.
     - none yet
   * - R82
     - The counter word on one one-port macro carries 0.5 updates of
       different counters per cycle, and without the head threshold in the
       word every update of a listed counter needs a head-check read.
     - rule broken (array table)
     - Not built. The counter unit keeps its two-port counts, list state and
       thresholds. A move must bank the word and keep the head threshold.
     - none yet
   * - R83
     - The merged event word is read again for every landed event write
       response, so an event costs three accesses and events to different
       queues are taken at one per three cycles.
     - performance
     - The moderation settings are held in flops with load enables, and the
       ring word stays in one macro.
     - event unit rate test in ``trm_event_random`` (0.500 per cycle)
   * - R84
     - The array table gives 57 macros against 51.8 allowed at 130 mW of
       logic power.
     - target missed (idle power)
     - Not met. The known issues give the macro count and the idle power
       target as missed.
     - ``make synth``, ``make power`` (not rerun)
   * - R85
     - The tracker's entries banked by tag bit 0 meet in one bank when one
       free list hands tags out in return order and one node holds most tags
       of the other bank.
     - performance
     - Two free lists by tag bit 0, handed out in turn, falling back to the
       other when one is empty. A conflict waits at most three cycles.
     - ``trk_bank_skew_full``, ``trk_random_full``
   * - R86
     - The tracker returns a burst's interlock grant at intake while its
       retire entry still waits behind held completions (a queue disabled
       event or a failure sweep's error events fill the event unit). New
       bursts then reuse grant numbers whose retires have not been applied,
       so retires keyed by grant number subtract bytes from the wrong
       entries, and a retire queue that copies the fields overflows at 136
       against 128.
     - data corruption, hang
     - The tracker sets a retire entry aside before it writes a burst, at
       most 128 bursts written or dropped and not yet retired. The retire
       entry copies the tag, generation, bytes and outcome, and the grant
       is returned at intake, so a burst that waits for an entry waits only
       on completions.
     - ``trk_cpl_stall_small``, ``trk_cpl_stall_full``,
       ``write_response_events``
   * - R87
     - In the reduced configuration a pool ID returns when its response is
       queued, so a client that does not take its 63 queued responses can
       be granted 63 more bursts against a queue of 63.
     - hang
     - The reservation lasts from grant until the client takes the
       response, and the room check is kept in every configuration.
     - ``trm_host_port_stall_local_small``, ``trm_host_port_stall_target``
   * - R88
     - A write-through's tag leaves the ordered tag queue at intake while its
       answer still waits, so result storage indexed by tag queue position
       is overwritten by a new write-through before the answer leaves, and
       a wrong fetched value is returned.
     - data corruption
     - The answer queue and the result storage are indexed by response
       slot, which the write-through holds until its result leaves.
     - ``trm_atomic_pipe_backpressure_small``, ``write_response_deadlock``
   * - R89
     - A completion that the decision stage makes at once (a blocked quiet
       whose wait ended, a cancelled or malformed command, a queue event)
       is reported ahead of the record of an operation of its queue that
       retired before the decision, in a cycle in which no record is valid
       at the merge. Software sees the quiet's counter update before the
       put's.
     - ordering violation
     - Each entry of the decision stage's completion FIFO is loaded with the
       count of retirements whose record is still owed, and waits until that
       many records have passed.
     - ``ord_release_fence_small_seed2``, ``ord_posts_no_slot_small``,
       ``ord_stall_quiet_small``, ``ord_stall_quiet_full``
   * - R90
     - A burst of 32 completions that ask for events fills the event output
       and the tracker's completion buffer, the response stage stops, and
       the last acknowledgement waits about 20 cycles at ``s_axis_rsp``
       before it is accepted. The fence latency, counted from acceptance,
       still reads 6.
     - target miss
     - None in the design. The measurement counts from acceptance, as the
       interface specification defines it. Each round reports the cycles
       for which acknowledgements were held, and the known issues give them.
     - ``fence_latency_events_16``, ``fence_latency_events_64``
   * - R91
     - A drained quiet waits for the decision stage's FIFO to be empty, and
       a stream of malformed commands of another queue keeps it full.
     - hang
     - None needed. The decision stage adds no completion while a drained
       quiet or fence is offered, so the FIFO only empties. The notes now say
       so.
     - ``ord_quiet_stream_small``, ``ord_stall_quiet_small``
   * - R92
     - The notes said that a retirement lowers the open-post counts, which
       Open posts lowers on answers and releases at once. Both decrements
       wrap the count and every later wait of the queue hangs.
     - hang
     - The notes are corrected. A retirement lowers the outstanding counts
       and the counts of parked, blocked and release waits, never the
       open-post counts.
     - ``ord_released_small``, ``post_answer_fence``
   * - R93
     - The planned banked layout of the outstanding counts stalls the later
       access of a bank conflict, and a retirement has no ready, so it would
       be lost.
     - hang
     - In that layout a retirement takes its bank first and only an issue
       waits. The layout in use has 1R1W arrays, which take a retirement in
       every cycle.
     - not built. ``ord_stall_fence_small`` runs the layout in use
   * - R94
     - An operation whose destination failed before issue has no entry and
       never passes the response stage, so no rule sends its retirement. A
       completion held in the response stage and one of these could also
       enter the completion buffer in the other order than they retired.
     - hang, ordering violation
     - Such an operation retires as its record enters the completion buffer,
       which it enters only while the response stage is empty.
     - ``trk_retire_gated_small``, ``trk_retire_reset_small``,
       ``trk_failure_small``
   * - R95
     - The notes left open which retirement and record of its first cycle a
       drained quiet's count takes, the cycle in which a retirement is
       offered, and where the quiet bound starts.
     - documentation
     - The notes give the load value (the owed records before the cycle,
       less a record taken in it), the retirement 2 cycles after the
       acknowledgement's header, and the quiet bound from the record.
     - ``ord_stall_quiet_small``, ``trk_retire_hold_small``,
       ``ord_latency_small``
   * - R96
     - A sweep step held in the tracker's response stage by a full
       completion buffer is decided against the next sweep's node once the
       failed-node map starts that sweep, so a wrong entry completes or the
       old node's entry is missed.
     - data corruption
     - The map starts no sweep until the last step of the one before has
       left the stage, and ``R1DecisionHeld_A`` checks that a held decision
       does not change.
     - ``trk_retire_gated_small``
