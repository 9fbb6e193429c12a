Design review
=============

The microarchitecture was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second review of the plan found R12
to R17, and the protocol models found R18 and R19. Each row gives the failing case, its severity, the fix or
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
