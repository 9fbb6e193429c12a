# Tahiti-RMA

Tahiti-RMA is the remote memory access engine of a 200 Gb/s network
interface. Software posts 64-byte commands to host rings, and the engine moves
data between the host memories of network nodes with one-sided puts, gets and
atomics. It is written in SystemVerilog for one clock of 400 MHz on ASAP7.

```
 AXI4-Lite --> ctrl --(register bus, clock enables to ten gated units)
 host rings -> frontend -> ordering -> tracker -> initiator ------> request TX
                 ^    |       ^   |        ^                |
        releases |    v       |   v        | response RX    v source reads
               counter <--- completions    |          host port <--> AXI4 master
                 event <---'              tracker           ^
 request RX -> target frontend -> target memory -----------> response TX
                                        |  ^
                                        v  | atomics, interlock
                                      atomic unit
```

## Features

| Feature | State |
| --- | --- |
| 256 command queues with doorbells, ring fetch and round-robin issue | built and tested |
| Puts and inline puts, segmented at 4 KB, with protection checks at the target | built and tested |
| Acknowledgement after the write responses of every byte | built and tested |
| 1,024-entry request tracker with generations | built and tested |
| Per-queue destination tables, fence and quiet, with two outstanding counts per queue, blocked queues replayed from the front end, and every waiting queue giving back its command slots, keeping heads only from a shared quarter of the buffer | built and tested, see the known issues |
| Read-ahead of the first packet of puts that wait for a fence | built and tested |
| 2,048 success and failure counters with triggered operations, posts beyond the 1,024 trigger slots failed at once, released operations held in a list per queue and handed back when they must wait, walks beside the update pipeline, open posts and post room counted per queue, and the disable sweep of stored posts | built and tested, see the known issues (two rate tests of the post path fail) |
| 256 event rings with interrupt moderation | built and tested |
| AXI4 master with 256 read IDs and a 1,024-beat reorder buffer shared by its clients | built and tested |
| Per-unit idle detection and clock enables | built and tested |
| Gets with local writes, destination failure sweep | built and tested |
| Atomics in 32 and 64 bits, FP32 and FP64 add, the 64-line atomic cache with its coherence interlock, write tickets and an invalidation that drains each marked line | built and tested |
| Format checks of every request at the target | built and tested |
| Put-with-signal | built and tested |
| Arrays in few large one-port macros, with pseudo-two-port and banked RAM wrappers | the host port, tracker, memory-region table, target memory engine and event unit moved; the other units not yet, see the known issues |

What is not built yet, and every test that fails, is listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Using it

| Command | What it runs |
| --- | --- |
| `make ci` | lint, test, elab, coverage, formal and mutants in turn, each to its end (CI runs it through `.ci/run`, which first checks for 6 GB of free disk) |
| `make lint` | Verilator `-Wall` and slang on the full and the reduced configuration |
| `make test` | every unit and top-level test and the measurements, in the simulator, with one compile per testbench configuration and the slowest tests first |
| `make elab` | the synthesis tool's elaboration check for latches, loops and undriven or multiply driven nets |
| `make coverage` | the unit and top-level tests in Verilator with line, branch and cover point coverage, 90% per unit, the longest builds and runs first ([doc/test_plan.rst](doc/test_plan.rst)) |
| `make formal` | the SymbiYosys proofs of `formal/` ([doc/test_plan.rst](doc/test_plan.rst)) |
| `make run-times` | copies the run times of the last `make test`, `make coverage` and `make formal` into `dv/test_times.txt`, `dv/coverage/run_times.txt` and `formal/proof_times.txt`, which order the runs of a fresh checkout |
| `make mutants` | the planted-fault check of the unit tests ([doc/mutants.rst](doc/mutants.rst)) |
| `make soak SEEDS=N` | the mixed random top-level test on N seeds in the reduced configuration (not in CI) |
| `make soak SEEDS=N SOAK_CONFIG=full` | the same test in the full configuration (not in CI) |
| `make synth` | synthesis and timing of each unit and the block (not in CI) |
| `make synth-table` | enters the figures of the last synthesis runs in [doc/synthesis.rst](doc/synthesis.rst) |
| `make pnr` | layout of each unit alone at the ASAP7 slow and fast corners, with the equivalence check, then `make gate-test` (not in CI, after `make synth`, [doc/layout.rst](doc/layout.rst)) |
| `make gate-test` | the block netlist from unknown state through reset, and `put_single` on the reduced block netlist (not in CI, after `make synth` or `make synth-trm_rma`) |
| `make power` | idle and full-load power of the block (not in CI, [doc/power.rst](doc/power.rst)) |
| `make model` | the Murphi models of the ordering protocol and the atomic pipeline (not in CI) |

The tools that run each step, and their versions, are listed in
[tools/README.rst](tools/README.rst). The reduced configuration is selected by
the define `TRM_SMALL`.

## Measured results

Each figure is measured by a test that `make test` runs, in the full
configuration. The single-engine tests emulate the remote nodes at the ports,
and the engine-to-engine tests join engines that are all this design, with
400-cycle host reads and writes on every node.

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| Eight-byte inline puts, 16 queues, 8 destinations, 2,000-cycle round trip | 0.48 per cycle | 0.502 per cycle | `inline_put_rate` |
| The same engine to engine, one initiator and eight target engines | 0.48 per cycle | 0.510 per cycle | `e2e_inline_put_rate` |
| Request beats filled, 4 KB puts, 400-cycle host reads | 95% | 98.6% | `put_beat_fill` |
| Target host write channel busy, 4 KB puts from 16 queues on three engines into a fourth | 95% | 98.5% | `e2e_put_fill` |
| Initiator host write channel busy, 4 KB gets from 16 queues to three engines | 95% | 99.6% | `e2e_get_fill` |
| Fetch-add to one word, four initiators, hitting the atomic cache | one per 2 cycles | one per 2.00 cycles | `atomic_add_rate` |
| FP64 add to one word | one per 6 cycles | one per 6.00 cycles | `atomic_fadd_rate` |
| First post-fence packet after the last pre-fence acknowledgement | 6 cycles | 6 cycles, margin 0 | `fence_latency` |
| The same with a 256-byte or 4 KB post-fence put, read ahead while it waits | 6 cycles | 6 cycles, margin 0 | `fence_latency_put`, `fence_latency_put_4k` |
| The same after four 8-byte inline puts that count on a counter, or that ask for an event, with each post-fence size | 6 cycles | 6 cycles, margin 0 | `fence_latency_counted`, `fence_latency_events` and their `_put` and `_put_4k` forms |
| The same after 8, 16 or 64 8-byte inline puts that ask for an event, or 16 that also count, with an 8-byte or 256-byte post-fence put | 6 cycles | 6 cycles, margin 0 | `fence_latency_events_8`, `_16`, `_16_put`, `_64` and `_counted_16` |
| Streaming rate of 50 queues beside 200 queues fenced behind a slow node, against their rate alone, over the middle two thirds of the acknowledgements | within 10% | 99.7% of their rate alone | `replay_fenced_rate` |
| Streaming rate of 16 queues beside 64 queues in the error state and 64 fenced behind a slow node, 400-cycle host reads | within 10% | 97.0% of their rate alone | `error_and_fenced_queues_rate` |
| Counter adds and sets of 15 queues beside walks of a list of 600 posts, full configuration | within 10% | 94.8% of their rate alone | `walk_bound_full` |
| Idle power against full load | at most 5% | 43.8%, missed after two attempts (SRAM macro leakage, see [doc/power.rst](doc/power.rst)) | `make power` |

Synthesis of the whole block at 2.5 ns on the ASAP7 slow corner (`make
synth`) is described, with its slack per unit, in
[doc/synthesis.rst](doc/synthesis.rst). In the latest unit runs recorded
there, every unit meets 2.5 ns alone, and the front end, ordering unit,
target front end, target memory engine, counter unit and host port keep
less than 200 ps of margin, as the known issues list. The block meets
2.5 ns by 51.7 ps, with its reset release timed.
Layout runs unit by unit from one configuration and SDC (`make pnr`, after
`make synth`). The control unit, initiator, target front end and target
memory engine, each under 100,000 cells after synthesis, are laid out at
full size, and the other seven units in the reduced configuration
(`TRM_SMALL`); the block's top module, which adds only the reset
synchronizer, the clock gates and the wake logic, is not laid out on its
own. Every unit routes with no DRC violation and every net routed, meets
setup and hold at the slow and fast corners, and its routed netlist is
proved equal to its sources; the gate-level reset and `put_single` tests
pass ([doc/layout.rst](doc/layout.rst)).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | package, common primitives, units and top, with `.f` file lists (`rtl/trm_rma.f` is the whole block) |
| `dv/` | unit testbenches, the four-engine top-level testbench and its reference model |
| `doc/` | interface specification, microarchitecture, design review, models, known issues |
| `model/` | Murphi models |
| `sw/` | C register header |
| `tools/` | everything that names the team's tools |
