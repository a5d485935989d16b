# Ackee-PDC

Ackee-PDC is a radiation-tolerant pixel data concentrator for one quadrant of a
collider tracker's pixel plane. It takes sixteen pixel-chip links, forms
clusters, merges them at one cluster per cycle, translates and centroids them,
and keeps them in a paged, SECDED-protected event store for up to 1,000
crossings of trigger latency. Every crossing goes to eight trigger-zone outputs
when its late-hit window closes, and to a readout port when a level-1 accept
names it. The RTL is Verilog-2005 and the checkers and testbenches are
SystemVerilog.

```
 links x16 ─> ak_lrx ─> ak_prs ─> ak_clu ─┐            mask (ak_mon)
                                           ├─> ak_mrg ─> ak_xlt ─> ak_com ─> ak_wr ─> ak_sto (4 banks)
                                 ...x16 ──┘      │                            │  ╲
                                            hit map (ak_mon)        descriptors  ak_zrd ─> 8 zone outputs
                                                                          ╲
                                                                           ak_l1 ─> readout
 ak_csr: APB4, TMR configuration, crossing counter, counters, error log, resync
```

The interface reference (`doc/interface.rst`) specifies everything seen at the
ports and registers. The unit plan (`doc/design.rst`) fixes the connections
between units, and `doc/design_review.rst` lists the review cases of the
architecture with the tests that cover them. The store subsystem harness and
its checkers are described in `doc/store_harness.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, shared includes in `rtl/include/`, file lists `rtl/<unit>.f` |
| `dv/` | unit testbenches, bound checkers (`dv/sva/`), protocol models, reference model, test inputs (`dv/tests/cases/`) |
| `doc/` | interface reference, unit plan, review table, protocol models, test plan, store harness |
| `syn/` | synthesis and layout config, constraints, report scripts and the layout check, TMR keep check |
| `sw/` | register header `ak_pdc_regs.h` |

## Running

| Command | What it does |
|---|---|
| `make check` | the CI run: lint, elaboration, every test, the formal proofs and the mutants, ending with `N passed, N failed` and its wall time. The coverage target is not part of it yet (see the known issues) |
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make elab` | Yosys elaboration of every unit, failing on latches, loops, undriven or multiply driven nets and initial values |
| `make test` | every self-checking test, in parallel, each writing its coverage file (`COVERAGE=0` builds plain models) |
| `make coverage` | merges the coverage files of the last `make test` and prints the line and branch figures of each unit and every cover point, failing below 90 % (the test plan gives the rules) |
| `make test-<name>` | one test, for example `make test-common_fifo` |
| `make model` | the Murphi protocol models (needs the Debian package `rumur`), outside CI |
| `make synth` | synthesis of `ak_pdc` on ASAP7 with the OpenROAD flow (`FLOW_HOME`, `syn/config.mk`, `syn/constraints.sdc`, 450 MHz), then static timing of the netlist at the slow corner, printing the cells and worst setup slack per unit and the twenty worst paths, outside CI. `SYNTH_TOP=<unit>` synthesizes one unit, and `NUM_CORES` sets the flow's threads |
| `make formal` | the SymbiYosys proofs of `dv/formal` (frame FIFO, merger, store subsystem at reduced sizes), ending with `formal: N proved, N failed`; an undecided proof or a time-out fails |
| `make pnr` | the layout of every unit of `PNR_UNITS` on ASAP7 with the OpenROAD flow from `syn/config.mk` and `syn/constraints.sdc`, outside CI, each followed by `syn/pnr_check.py`, which fails on a missing report or section, an unparsed line, a negative setup or hold slack at either corner, an unrouted net or a DRC violation. `make pnr-<unit>` lays out one unit |
| `make netlist` | the netlist checks of the synthesized `ak_pdc` (a reference-model run in Verilator, leaving reset from unknown values in Icarus, a TMR upset), outside CI; `make netlist-csr` runs the last two on a netlist of `ak_csr` alone |

The test command for CI is `make check`, called by `.ci/run`.

## Features

Every unit of the architecture is built as RTL and wired in `ak_pdc`, where
each link's receiver, parser and clusterizer form one link module (`ak_link`):

- `ak_lrx`: 32-offset sync search, CRC-16 frame check, relock on the next sync
  word, 64-word frame FIFO with commit and rollback at one word per cycle,
  per-link counters and error-log entries;
- `ak_prs`: fixed and context formats, time-stamp extension, expected crossing
  per link with adopt mode, range and error tokens, malformed-sequence
  recovery, and no token flood from a link that keeps losing frames;
- `ak_clu` and the noisy-pixel mask in `ak_mon`: single and four-pixel-group
  clustering behind a SECDED mask, with a pipelined lookup per link that
  issues a read for every new mask word without waiting for earlier answers;
- `ak_mrg`: oldest-crossing-first merge at one cluster per cycle, completion
  pointers, ticks with incomplete masks, progress;
- `ak_xlt` and `ak_com`: double-buffered SECDED translator with a hitless
  swap at a named crossing and shadow-copy writes beside the lookups, zone
  code with overlap, pipelined centroid divider;
- `ak_wr`, `ak_sto`, `ak_zrd`, `ak_l1`: window and early close, pointer cache,
  a set of late crossings that takes a late hit per cycle, four-record pages
  from four free lists used in turn through a pick register chosen a cycle
  ahead, a writer lag limit, per-bank record queues, a descriptor table
  whose port takes a read per cycle and forwards between accesses in flight,
  four SECDED banks with arbitration and scrubbing, zone walk at one
  record per cycle, accept queue with expiry hand-over and framed events with
  CRC-32;
- `ak_csr` and the hit map in `ak_mon`: APB4 registers, triplicated
  configuration, counters that add simultaneous events, an error log fed by
  every unit and every receiver, interrupt, a resync sequencer that waits on
  each unit's own idle state, table access; a hit map interleaved over eight
  RAMs per buffer with merging update queues.

## Measured results

Each figure comes from the make target named beside it, run on this tree.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Centroid | bit-exact over all 1,048,575 pulse-height and hit-mask patterns, worst error 0.01533 pixel | bit-exact, at most 1/64 pixel | `make test-mid_com_exhaustive` |
| Merger rate | 1 cluster per cycle with every input backlogged (period 64) | 1 cluster per cycle | `make test-mrg_throughput` |
| Merger rate, mixed traffic | a cluster in every one of the 20,067 cycles in which one waited, with frame ends, ticks and error tokens from all links | 1 cluster per cycle | `make test-mrg_mixed` |
| Translator table access at full rate | 512 shadow writes in 2,568 cycles with a lookup in every cycle, and 64 table reads that cost 64 lookup cycles | no lookup cycle per shadow write, at most one per read | `make test-mid_xlt_shadow` |
| Parser rate | 170 words taken in 171 cycles with the output ready | 1 word per cycle | `make test-front_prs` |
| Zone reader rate | 1.000 record per cycle, no gap between pages or crossings | 1 record per cycle | `make test-store_zrd_rate` |
| Writer rate | 11 hits offered per 12 cycles, taken with no stall | 1 hit per cycle | `make test-wr_rate` |
| Writer rate with late hits | 2,200 late hits of 200 crossings at 11 per 12 cycles, no stall | 1 hit per cycle | `make test-wr_late_burst` |
| Hit map at the target load | 162,804 updates at 0.844 per cycle, none dropped | no update dropped | `make test-csr_hmap_rate` |
| Clusterizers and mask at the target load, 20,000 crossings | no frame FIFO overflow, frame end out at most 28 cycles after its frame is committed (period 12 and 8) | no cluster dropped | `make test-front_clu_load`, `make test-front_clu_load_p8` |
| Target load, 20,000 crossings | 202,235 records on the zones, no mismatch, no healthy crossing flagged, no hit-map drop, idle hit-map buffer within the model's bits | no cluster dropped | `make test-e2e_load` |
| End-marker latency at the target load | worst 149 cycles | 172 cycles ((W+1)P+64, W=8, P=12) | `make test-e2e_load` |
| Descriptor table scrub pass at period 8 | 10 passes, longest 17,013 cycles, longest table wait 4 cycles | 35,840 cycles (1024 (16 + 19)), wait at most 12 | `make test-e2e_p8` |
| Peak store occupancy at the target load | STORE_PEAK 2,969 pages (testbench count 2,978, model 2,974 to 2,990) | printed | `make test-e2e_load` |
| Period 8, 20,000 crossings | 134,985 records on the zones, no mismatch, no healthy crossing flagged, worst end marker 126 cycles against 168, STORE_PEAK 2,112 pages (testbench count 2,122, model 2,120 to 2,136) | no cluster dropped | `make test-e2e_p8` |
| Recovery, 20,000 crossings | every fault flagged and every link realigned within its bound, 203,224 records on the zones, no crossing away from a fault flagged, worst end marker 150 cycles | every affected crossing flagged, nothing unflagged differs from the model | `make test-e2e_recovery` |
| Window of 30 crossings, 5,000 crossings | 50,388 records on the zones, no mismatch, worst end marker 363 cycles | 436 cycles ((W+1)P+64, W=30, P=12) | `make test-e2e_w30` |
| End-marker latency with no traffic | worst 143 cycles | 172 cycles | `make test-top_smoke` |
| Translator table readback at the target load, 2,178 crossings | 1,760 table reads of both copies, longest wait 7 cycles, no drop, worst end marker 133 cycles | no cluster dropped, 172 cycles | `make test-top_xlt_readback` |
| Formal proofs | frame FIFO count, order and RAM collision and merger oldest-first by induction; merger flow to depth 10 and store subsystem ownership, event order and window to depths 20, 15 and 22 (bounded) | proved | `make formal` |
| Writer unit timing at 450 MHz, slow corner, before placement | worst +452.3 ps (22 levels) | 333 ps (15 % of the period) | `make synth SYNTH_TOP=ak_wr` |
| Setup slack at 450 MHz, slow corner, before placement, on the tree before this release's writer, table, FIFO and hit-map changes | worst +70.9 ps (`ak_wr` free-list peak register, 43 levels), no failing path | no negative slack | `make synth` |
| Size | 848,890 cells and 46 fakeram macros | printed | `make synth` |
| Page-lifecycle model | 2,152,495 states, no error | no error, no deadlock | `make model` |
| Writer-pipeline model | 121,200 states, no error | no error | `make model` |
| CI time | not measured on this tree alone. The local `make check` of the merged tree shared the machine with a layout and a synthesis and built the tests with coverage, and one top-level build took more than 45 minutes there | 30 minutes on 8 cores | `.ci/run` |

The block synthesis figures were taken on the tree before the page pick
register, the counter copies, the pipelined descriptor table, the frame-FIFO
macros and the smaller hit-map queues, and have not been taken again. The
figures of `e2e_load`, `e2e_p8`, `e2e_recovery`, `e2e_w30` and `top_smoke` come
from a local run of `make check` on the merged tree, before the last two
branches (top-level bus, lag and backlog tests, and the netlist checks) and the
last fixes were merged; the unit figures come from the branch that changed the
unit.

## Known issues

Each line is a test that fails, a target that is missed, a feature or check
that is not built, or a weakness found while building the units. The failing
tests are also listed in `dv/known_failures.txt`, which CI reads.

| Issue | Reason or state |
|---|---|
| Failing tests | `top_expired_read`: a descriptor handed over to an accept that the readout holds past its expiry is read over APB (table 4) without the expired bit, against the interface reference (Expiry); the trigger unit now marks a handed-over descriptor when the expiry engine passes it (`l1_handover` passes against a table model), and the case has not been traced further at the top level. `top_clear_first`: counter clears written back to back, with no idle cycle between the APB transfers, hang the bus: after two clears the third write never sees PREADY, against the no-wait-state register access of the interface reference, so the error-log and counter checks after the clears are not reached. `top_upsets`: at its seed the second translator upset drew the entry of the first, whose raw word still held the first flip, and the case stopped (the testbench now draws another entry, which has been linted but not run); run at seeds 40 and 41, `ECC_CORRECTED` equals the model's 13 reads, but `ECC_UNCORRECTABLE` reads 8 against the model's 9, and `RETIRED` reads 130 and 11 against the quarantined chains (2 to 7 and 3 to 7 pages). `top_swap_restart`: after a resync whose marked strobe comes as soon as `RESYNC_WAIT_MARK` reads 1, end markers come about 985 cycles after their strobes against 136, with 84 frame-FIFO overflows. `top_writer_lag`: the event of a live accept for a crossing ticked during a 2,200-crossing zone stall ends 831 ready cycles after the first end marker of its crossing, against the readout bound of the reference. On the merged tree three tests that passed on their own branches fail: `harness_full` has every usable page in use in only 44,363 of 200,000 cycles against its own stimulus bound of half the cycles, with 87,916 of 151,661 hits late; `wr_tokens` logs 56 tokens of closed crossings where its testbench expects 55; and in `wr_tok_causes` a token log entry matches no token on a closed crossing of the testbench's model. None of the three has been analysed. All eight are listed in `dv/known_failures.txt`. |
| Layout | `make pnr` and its report check are built. The first unit, `ak_zrd` (38,286 cells after synthesis), was still in detailed routing when this tree was submitted, with 2,219 violations left in the first iteration, so no unit has a layout figure yet and timing after placement and at the fast corner is not known. No unit has been laid out at reduced parameters. |
| Netlist checks | `make netlist` is built, but no netlist of the whole block exists: the block synthesis of this session did not finish. On a netlist of `ak_csr` alone, `make netlist-csr` passes (reset from unknown values with every control output known, and a TMR upset of one copy of `IRQ_ENABLE` and `LATENCY` that reads and acts correctly). The reference-model run in Verilator has not been built on any netlist; the C++ of the `ak_csr` netlist alone did not compile in 7 minutes. |
| Synthesis figures | The block has not been synthesized since the page pick, the counter copies, the frame-FIFO macros, the hit-map queues and the descriptor table changed. `make synth SYNTH_TOP=ak_wr` on the new writer gives a worst slack of +452.3 ps (22 levels, a free-list read return to the retired count), above the 333 ps (15 % of the period) that the block needs before placement. The block figures in the results table (+70.9 ps, 848,890 cells) are those of the tree before these changes. `ak_strobe` and `ak_resync_restart` are still single registers that reach several units. The parser's unit slack fell from 644.5 to 619.0 ps with the crossing kept beside each FIFO word. |
| Size | Unit synthesis puts the saving of the frame FIFOs in `fakeregfile_64x64` macros and of the quarter-word hit-map queue entries at about 254,000 cells for 16 more macros (unit plan, Macros). The block count has not been taken. With the smaller queue entries, `csr_hmap_drops` drops 13,313 updates of hot words instead of 12,755; `csr_hmap_rate` still drops none at the target load. |
| Page waits | Records still waited for a free page in about 128 cycles of a 20,000-crossing run at the target load, 165 at period 8 and 92 in `e2e_recovery`, measured on the tree before the pick register. These counts have not been taken again. The end-marker bounds are met. |
| Formal proofs | `make formal` proves the frame FIFO (count, order and the RAM collision rule) and the merger's oldest-first rule by induction. The merger's flow (nothing lost or duplicated, order) is proved only to a depth of 10, and the store subsystem's ownership, event order and window properties only to depths of 15 to 22 cycles, in which the sweep takes about 12, so the proofs see 3 to 10 cycles of traffic and not a page's whole life (more than 40 cycles). The event bound is not proved: it fails only after 770 ready cycles. The store proofs drive no tokens, no tick mask and zero hit bits beyond the crossing and zone code. `ak_wr` keeps `CN_W` at `CID_W + 2`, so 16 descriptors need 64 crossing numbers. |
| Coverage | `make coverage` is built, but its target is not met and `make check` does not run it. On 179 of the 196 tests (the rest stopped early or were still building in that run), every unit is above 90 % (99.4 % of lines and 98.6 % of branches in total), but 20 cover points are not hit: `write_held_by_swap`, which the refusal of shadow writes during a pending swap has made unreachable, the counter clears at a close and at an event, `masked_every_link`, the full writer log queue, an idle point of the trigger-unit checker and the block's ECC and quarantine points, which only the tests of the trigger and ECC build reach. Building every test with coverage made the C++ of one top-level build take more than 45 minutes. Cover points of the test plan that are not written as cover properties: two accepts sharing a descriptor, a live accept waiting at the head, edge 4,090, the idle hit-map buffer read, the wrap window and retired-list skips. |
| Top-level checks | One build binds every checker of `dv/sva` and runs `top_mixed_sva` and `e2e_load_sva` (2,000 crossings). Its build took 35 processor minutes against 13.5 for the plain build. The planted test bug that should make the equality checks of `top_reset_first` and `top_resync_first` fail is written (`dv/mutants/planted_tests.patch`) but has not been run. The latency check of `top_mixed` leaves out end markers whose bound meets a zone stall or that tick within 8 stall lengths after one (8 is the testbench's own figure). The reference bounds end markers only while every zone output is ready and the store runs at its budget rates, and gives no bound while the backlog of a stall drains, so these end markers are reported and not checked. In a run of `top_mixed` on this tree (passing), 491 of the 5,696 end markers whose bound meets a stall and 427 of the 8,464 that tick after one ended came later than 172 cycles, the latest at 253 and 233 cycles. If the bound is meant to hold as soon as every zone output is ready again, those 427 break it. The in-traffic `ERRLOG_CLEAR` of `top_clear_first` now reads the log 8 crossings after the clear and compares every entry with the model's incomplete closes, but the run stops at the counter-clear hang before it. `top_link_midframe` passes since the model lets a link disabled while its clusters are on the way to the writer leave the progress at once, so those clusters may be stored or late; its `LATE_HITS` bound is therefore 0 to 146. `top_masked_links` is written for `masked_every_link` and the burst of clears in `top_clear_first` for the counter clears at a close and at an event; no coverage build has confirmed the hits. The bound from a crossing's expiry to the return of its chain is checked by `ak_l1_sva` in the unit and harness tests only. The splice check of `top_upsets_free` assumes that a spliced page is not popped again before the run ends. |
| Trigger unit | The readout and expiry bounds of the reference assume no ECC error and no two starved requesters in one bank. Between two accepts that take an entry, at most 1,023 accepts that take none are answered, and any further one gets no event. How `ak_wr_cn` moves around a resync restart in the block has not been checked, so the lag wrap count is cleared there. After a long zone stall the writer closes about one crossing per 7.2 cycles and the expiry engine's n - 1024 rule then holds it again, and the reference bounds neither. |
| Descriptor table | While a read waits, the writer holds a close back after a close or write-back, so modifying reads granted every other cycle without a pause could hold closes back without end; no traffic of the tests comes near it. The wait bounds (`AK_DT_WAIT_MAX` 12, a scrub read within 19 cycles of its interval) come from an exhaustive search of the grant rules by `dv/wr/desc_port_bound.py`, which is not run by any make target. |
| Writer log port | The writer's entries wait in a 16-entry queue (`ak_wr_log`), and `wr_tok_burst` logs every token with at most two waiting. The error log's own two-entry queue for the writer is served in turn with the other sources, so with several sources logging at once a writer entry can still be dropped there before the log is full. No test fills the writer's queue or sends a burst of table results. |
| Translator | A shadow write while a swap is pending is refused with PSLVERR. If the control unit's and the translator's pending flags ever disagreed, for example after an upset, a write could be dropped without PSLVERR. At full merger load a table read waits up to 18 cycles, and the scrubbers get no cycle while lookups run back to back. |
| Untested paths | A scrub write-back dropped because a store word was written after the scrub read is not reached at the top level (`top_scrub` reaches it in the mask, and `wr_desc_scrub` in the descriptor table's unit test). |
| Uncorrectable descriptor | The expiry engine quarantines the chain of an uncorrectable descriptor with the head, tail and count read from that descriptor, so RETIRED counts whatever the upset left, and the pages stay lost until the next resync. |
| Long backlogs | Waits of more than 255 crossings and losses of more than 2,047 frames recover without a resync (`front_prs_long_wait`, `front_prs_long_loss`, `top_link_backlog`). A loss that falls short of a multiple of 4,096 frames by less than the age of the next marker still ends in the slip state. The receiver's frame-too-long log entry is not exercised at the top level. |
| Error log | Receiver causes and the parser's time-stamp errors on open crossings leave no error-log entry, because the writer logs a token only when its first crossing has already closed (interface reference, Counters, error log and interrupt). The good-frames counter lags a marker by more than 5 cycles, and the reference gives no bound. |
| Review cases | R29 (several starved requesters on one bank, and their order) is open in the reference and has no test with five starved requesters. R30 to R36 on the pipelined descriptor table and the page pick are answered in the reference and tested (design review). |
| Mutants | All 30 rows are drawn. Rows 7 and 19 are waived (register reset values that nothing reads before it is written). Rows 14 and 25 are proved equivalent with eqy, and row 30 (the reset value of `ev_cn_q` in `ak_l1_reader`) by k-induction in SymbiYosys on a miter of the gold and the mutated trigger unit, which now also compares the writer-lag registers. The mutants are built without coverage and no longer share compiled objects with the test builds. |
| Merger | The merger passes at most one token per beat and none in a tick beat, so a link that has really slipped, with one token per hit, takes merger bandwidth. Oldest-first is exact up to 31 crossings of age, and older heads are ordered by the tree. A hit sent after progress claims its crossing but before the close is judged late by the writer; the merger never sends one, and the formal store proof leaves it out. |
| Time-stamp slips | A slip that coincides with a frame loss is flagged only once, as the interface reference states. |
| Chance sync match | The sync pattern appearing across two data words costs a frame and is flagged. |
| Corrected mask word on a removed hit | A hit that the mask removes leaves no cluster, so a corrected error in its mask word flags no crossing. The read is counted and logged. |
