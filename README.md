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
| `make check` | the CI run: lint, elaboration, every test with coverage on, the coverage check of that run, the formal proofs and the mutants, ending with `N passed, N failed`, its wall time and the processor time of every step added up |
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make elab` | Yosys elaboration of every unit, failing on latches, loops, undriven or multiply driven nets and initial values |
| `make test` | every self-checking test, in parallel, each writing its coverage file (`COVERAGE=0` builds plain models) |
| `make coverage` | merges the coverage files of the last `make test` and prints the line and branch figures of each unit and every cover point, failing below 90 % or on an unhit cover point that is not listed in `dv/coverage/known_misses.txt` (the test plan gives the rules) |
| `make test-<name>` | one test, for example `make test-common_fifo` |
| `make model` | the Murphi protocol models (needs the Debian package `rumur`), outside CI |
| `make synth` | synthesis of `ak_pdc` on ASAP7 with the OpenROAD flow (`FLOW_HOME`, `syn/config.mk`, `syn/constraints.sdc`, 450 MHz), then static timing of the netlist at the slow corner, printing the cells and worst setup slack per unit, each unit's worst input and output port paths and every path from an input port to an output port under the unit budgets of the unit plan (Layout), recovery and removal slack per unit, and the twenty worst paths, outside CI. `SYNTH_TOP=<unit>` synthesizes one unit, `SYNTH_PARAMS` sets its parameters, and `NUM_CORES` sets the flow's threads. The netlist gets the stamp of its RTL |
| `make formal` | the SymbiYosys proofs of `dv/formal` (frame FIFO, merger, store subsystem at reduced sizes), ending with `formal: N proved, N failed`; an undecided proof or a time-out fails |
| `make pnr` | the layout of every unit of `PNR_UNITS` on ASAP7 with the OpenROAD flow from `syn/config.mk` and `syn/constraints.sdc`, outside CI, each started from a clean folder when its stamp differs from the tree's, with port delays counted from a reference pin of the unit's own clock tree at each corner, and each followed by `syn/pnr_check.py`, which fails on a stamp other than the tree's, a missing report or section, an unparsed line, a negative or missing setup, hold, recovery or removal slack at either corner, a clock at either corner other than `ak_clk` on its port at the period of `syn/constraints.sdc`, a port other than the clock without both a minimum and a maximum delay, an unconstrained endpoint, an unrouted net or a DRC violation. `make pnr-<unit>` lays out one unit |
| `make netlist` | the netlist checks of the synthesized `ak_pdc`, outside CI: leaving reset from unknown values and a TMR upset in Icarus, and a reference-model run of 300 crossings in Verilator on a gate-level form of the netlist, in which yosys replaces every cell by the gates of its liberty function. It reads the `make synth` output unless `NETLIST=<path>` names another netlist, and fails when the netlist is missing or its stamp is not that of the tree. It takes about 20 minutes with a peak of 8,352 MB in the verilation (results table), and `JOBS` sets the jobs of its C++ build. `make netlist-csr` runs the Icarus checks on a netlist of `ak_csr` alone |

The test command for CI is `make check`, called by `.ci/run`.

## Features

Every unit of the architecture is built as RTL and wired in `ak_pdc`, where
each link's receiver, parser and clusterizer form one link module (`ak_link`):

- `ak_lrx`: 32-offset sync search, CRC-16 frame check, relock on the next sync
  word, 64-word frame FIFO with commit and rollback at one word per cycle,
  per-link counters and error-log entries;
- `ak_prs`: fixed and context formats, time-stamp extension, expected crossing
  per link with adopt mode, range and error tokens, malformed-sequence
  recovery, a frame end for every marker, and no token flood from a link that
  keeps losing frames;
- `ak_clu` and the noisy-pixel mask in `ak_mon`: single and four-pixel-group
  clustering behind a SECDED mask, with a pipelined lookup per link that
  issues a read for every new mask word without waiting for earlier answers,
  over a request port with credits whose grant comes from a register;
- `ak_mrg`: oldest-crossing-first merge at one cluster per cycle, completion
  pointers, ticks with incomplete masks, progress, a 48-bit count of waiting ticks,
  a repeated tick after a `WINDOW` write, a restart flag on tick 0 and a head age
  limit that keeps every crossing number after it exact through any zone stall;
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
  each unit's own idle state at every strobe period, table access; a hit map
  interleaved over eight RAMs per buffer with merging update queues;
- `ak_pdc`: one last reset-synchronizer stage per unit, so every unit's reset
  tree is released on the same edge from a register of its own.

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
| Target load, 20,000 crossings | 203,175 records on the zones, no mismatch, no healthy crossing flagged, no hit-map drop, idle hit-map buffer within the model's bits | no cluster dropped | `make test-e2e_load` |
| End-marker latency at the target load | worst 145 cycles | 172 cycles ((W+1)P+64, W=8, P=12) | `make test-e2e_load` |
| Descriptor table scrub pass at period 8 | 10 passes, longest 17,033 cycles, longest table wait 4 cycles | 35,840 cycles (1024 (16 + 19)), wait at most 12 | `make test-e2e_p8` |
| Descriptor table close hold | worst 7 cycles in a row with late flags of two crossings in every cycle (28 before the bound); exhaustive search: close hold 7, read wait 12, scrub grant 19 | `AK_DT_CLOSE_HOLD_MAX` 7, `AK_DT_WAIT_MAX` 12, `AK_DT_SCRUB_GRANT_MAX` 19 | `make test-wr_desc_close_starve`, `make wr-desc-port-bound` |
| Accepts without an entry | 1,155 accepts into a stalled readout: 32 take an entry, 1,023 are answered by overflow events, 100 get no event, and `ACCEPTS_LOST` reads 100; `ACCEPTS` equals `EVENTS` plus `ACCEPTS_LOST` after the drain | each accept without an event counted and logged | `make test-top_accepts_lost` |
| Several starved store requests in one bank | `top_starve_banks` (`STARVE_LIMIT` 1, 830 crossings at period 64): two starved requests in one bank reached 711 times and three 66 times, 276 events (207 while several were starved) each within its readout bound (smallest margin 95 cycles for an event with records), 521 expired chains in a free list at most 12 cycles after the due edge against 56, 27 handed-over chains at most 2 cycles after the trailer against 9, no mismatch with the model. `top_starve_default` (`STARVE_LIMIT` 16): two starved requests 7 times, 470 events, expired chains at most 22 cycles against 116 | the bounds of the interface reference (Expiry), `98 + (STARVE_LIMIT + 3) * N` for the readout | `make test-top_starve_banks`, `make test-top_starve_default` |
| Writer catch-up with records | `top_lag_records`: zone outputs stalled for 1,294 crossings with 409 records in the lagging crossings, 10,512 gaps between end markers checked during the catch-up, worst gap less its records 28 cycles against 88, and all 455 crossings ticked after the lag fell to 1 within 152 cycles against the normal bound of 640 (period 64) | `56 + 2 * STARVE_LIMIT` plus one cycle per record, then the end-marker bound | `make test-top_lag_records` |
| Stimulus across builds | `top_mixed` at seed 44: stimulus logs of the shared coverage build and of the build with every checker bound identical, line by line. Every unit testbench but the store harness's draws from per-source generators, and their tests gave equal run logs in the plain and the coverage build (every test of ten testbenches, at least one test of each other) | identical | `make test-top_stim_match`, `make COVERAGE=0 test-<name>` against `make test-<name>` |
| Resync at every strobe period | `RESYNC_WAIT_MARK` 1,056 to 1,064 cycles after the `CTRL.RESYNC` write at periods 8, 9, 10, 11, 12 and 64 with light traffic, every crossing ticked before the restart with its end marker on all eight zone outputs, at most 28 cycles after its tick, no mismatch with the model | 40,000 cycles (`AK_RESYNC_MAX`), an end marker for every crossing | `make test-top_resync_periods_p8` (and `_p9` to `_p64`), `make test-top_resync_markers` |
| Writer catch-up past a counter range | `top_lag_wrap` (period 8, zone outputs stalled for 4,200 strobes): worst gap between end markers 7 cycles less records against 88, lag back at 0 or 1 21,807 cycles after the strobe stopped, every accept after the resume answered by a full event | the lag back at 0 or 1, gaps within `56 + 2 * STARVE_LIMIT` | `make test-top_lag_wrap` |
| Writer catch-up with the strobe running | `top_lag_wrap_running` (period 8, zone outputs stalled for 4,200 strobes, strobe never stopped): lag back at 0 or 1 22,175 strobes (177,403 cycles) after the release, worst gap between end markers 10 cycles against 88, worst end marker after the return 61 cycles against 136, one end marker per crossing on every zone, 115 accepts answered in order, 55 s of processor time in the run of commit c69424a | the lag back at 0 or 1 | `make test-top_lag_wrap_running` |
| Writer catch-up past a 16-bit lag | `top_lag_stall_long` (one link, empty frames, zone outputs stalled for 65,664 strobes at period 8, then period 64): 74,744 crossings with their end markers on all eight zones in order, worst gap 7 cycles against 88, lag back at 0 or 1 7,938 strobes after the release, worst end marker after the return 110 cycles against 136, 235 s of processor time | the lag back at 0 or 1, gaps within `56 + 2 * STARVE_LIMIT` | `make test-top_lag_stall_long` |
| Zone stalls with traffic past half and all of the crossing range | `top_stall_traffic_sva` and `top_stall_traffic_wrap_sva` (period 8, W 4, sixteen links at 0.3 clusters per crossing, zone outputs held from crossing 4 for 2,664 and 4,364 strobes, then period 64 until fewer than 50 crossings are unclosed): 3,168 and 5,076 crossings ended in order on all eight zones, no record in a crossing other than its own, no crossing without the incomplete flag missing a record, worst catch-up gap 33 and 36 cycles less records against 88, `LATE_HITS` 823 and 994 within the bounds that the lost frames leave (5 to 13,744 and 6 to 22,688 of the clusters that never appeared), no checker fired (26 s and 44 s of processor time) | a crossing closed before a link's frame end carries the incomplete flag or every record of the link, every cluster in its own crossing or counted | `make test-top_stall_traffic_sva`, `make test-top_stall_traffic_wrap_sva` |
| `WINDOW` lowered in traffic | eight writes lowering W from 8 to 1, 2 or 3 with 93 crossings open: 38 flagged incomplete, no record missing from a crossing closed without the flag, no mismatch with the model | no crossing unflagged with records missing | `make test-top_window_lower`, `make test-top_window_lower_sva` |
| Peak store occupancy at the target load | STORE_PEAK 2,980 pages (testbench count 2,991, model 2,988 to 3,004) | printed | `make test-e2e_load` |
| Period 8, 20,000 crossings | 135,513 records on the zones, no mismatch, no healthy crossing flagged, worst end marker 125 cycles against 168, STORE_PEAK 2,116 pages (testbench count 2,125, model 2,122 to 2,140) | no cluster dropped | `make test-e2e_p8` |
| Recovery, 20,000 crossings | 445 faults, every one flagged, no crossing away from a fault flagged, every realignment within 164 cycles of the next sync word, 19,574 unflagged crossings equal to the model, 202,871 records on the zones, worst end marker 146 cycles | every affected crossing flagged, nothing unflagged differs from the model | `make test-e2e_recovery` |
| Window of 30 crossings, 5,000 crossings | 50,202 records on the zones, no mismatch, worst end marker 354 cycles | 436 cycles ((W+1)P+64, W=30, P=12) | `make test-e2e_w30` |
| End-marker latency under token floods | worst 147 cycles against 172 (`top_flood_gap`), 171 against 208 (`top_flood_window`), 243 against 280 (`top_flood_slipped`), 145 against 172 (`top_flood_resync`), by the flood checks; after a zone stall under a flood 1,902 against 280 (`top_flood_stall`, known failure) | (W+1)P+64 | `make test-top_flood_gap` and the other four |
| End-marker latency with no traffic | worst 143 cycles | 172 cycles | `make test-top_smoke` |
| Translator table readback at the target load, 2,201 crossings | 1,778 table reads of both copies, longest wait 7 cycles, no drop, worst end marker 136 cycles | no cluster dropped, 172 cycles | `make test-top_xlt_readback` |
| Formal proofs | by induction: frame FIFO count, order and RAM collision, merger flow and oldest-first, one event per accept in accept order on the trigger unit (`l1_order`), the same with resync restarts, numbered from 0 after each (`l1_restart`, 190 s run alone), no hit outside the window stored by the writer (`wr_window`); bounded: free-list ownership to depth 20, store subsystem ownership, event order and window to depths 20, 20 and 22, trigger-unit event bound to depth 100, lost-accept limit to depth 20; event bound not proved | every property proved | `make formal` |
| Unit synthesis under the unit budgets, slow corner, before placement, at the layout sizes | worst setup `ak_wr` +174.7 ps (`ak_fl_gnt[0]` to the sweep index, commit 0019ca3, before the registered scrub settings; outputs `ak_store_peak`, `ak_store_used` and `ak_store_retired` +811.9, +864.4 and +913.9 ps, every path into the descriptor table macros +478.4 ps or more at 52847f2), `ak_mon` +451.6 ps (`ak_cfg_scrub_interval[3]` to a mask scrubber's state, 3405620), `ak_l1` +276.3 ps (af330a5), `ak_xlt` +390.4 ps (b49cb75), `ak_mrg` +98.2 ps (`ak_cfg_window` to the output slice, c688ffe), `ak_sto` +319.2 ps (fb1833d); no failing path in any of them. These are hierarchical syntheses whose port paths are optimistic (Known issues, Layout) | every path passes under the unit budgets (unit plan, Layout) | `make synth SYNTH_TOP=<unit> SYNTH_PARAMS=...` |
| Setup slack at 450 MHz, slow corner, before placement (stamp 543a62a96e74da06, commit 6066faa) | worst +124.1 ps (`u_mrg`, the registered crossing number `cn_q` to a link's registered head crossing age, 29 levels), the only path of the twenty worst below +333 ps (Known issues, Synthesis figures), worst input port path +781.5 ps (`ak_paddr_i[14]` to the APB read data, 20 levels), no failing path in any unit. Recovery is negative in most units (down to -34,367 ps in `u_mon`), because the reset trees are not buffered before placement, and is judged only in the unit layouts | 333 ps (15 % of the period) | `make synth` |
| Size (stamp 543a62a96e74da06) | 627,428 cells and 62 macros; largest units `u_clu` 120,063 (sixteen clusterizers), `u_mon.u_hmap` 96,526, `u_wr` 59,981, `u_zrd` 59,526, `u_csr` 59,507, `u_mrg` 59,109 | printed | `make synth` |
| Block netlist against the reference model (stamp 543a62a96e74da06, commit 6066faa) | `netlist_model`: 300 crossings at period 12 in 8,412 cycles, 1,246 records stored and 2,408 end markers on the zones, 57 events, no mismatch, worst end marker 80 cycles against 172; `netlist_xreset` and `netlist_tmr` pass in Icarus. `make netlist` took 1,076 s with `JOBS` 4: gate mapping 184 s at a peak of 6,453 MB (1,579,148 gates, 96,256 of them flip-flops), verilation 517 s at 8,605 MB, C++ build 134 s, model run 30 s, and `netlist_xreset` and `netlist_tmr` 169 s and 134 s | no mismatch | `make netlist` |
| Page-lifecycle model | 2,152,495 states, no error | no error, no deadlock | `make model` |
| Writer-pipeline model | 121,200 states, no error | no error | `make model` |
| Build of the shared `tb_ak_pdc` model with line and cover-point coverage, `-O1`, only the memory words public | 1,899 s wall, 1,221 s processor time, against 2,749 s and 2,977 s for the plain backdoor build that `make check` used before (`-Os`, every signal public), both with `ccache` off on the shared machine at a load average of 11 to 26 | 30 minutes for the whole `make check` on 8 cores | `make build-model-top_two_accepts` |
| Run time on the shared build | `e2e_wrap` 31 s of processor time, against 65 s on the plain backdoor build | not set | `make test-e2e_wrap` |
| CI time | 1,266 s wall for `make check` in a local `.ci/run` of commit 0103390 (this tree's RTL and tests) with `JOBS=8` on 8 cores, nothing else running and a cold compiler cache, ending 410 passed, 0 failed (two known failures), and 8,866 s of processor time added up over every step (static checks 67 s, tests 5,533 s, coverage 6 s, proofs 1,018 s, mutants 2,239 s) | 7,200 s of processor time, 30 minutes on 8 cores | `.ci/run` |

The figures of `e2e_load`, `e2e_p8`, `e2e_recovery`, `e2e_w30`, `top_smoke` and
`top_xlt_readback` come from the local `.ci/run` of commit be4fe92, which has
this tree's RTL. The scrub passes of `e2e_p8` come from an earlier tree's run.
The unit figures come from the branch that changed the unit, and the layout and
synthesis figures name their stamp.

### Unit layouts

Each unit is laid out alone by `make pnr-<unit>` at 450 MHz, from `syn/config.mk`, `syn/constraints.sdc` and the unit's settings in `syn/pnr_units.sh`, and checked by `syn/pnr_check.py`. The port budgets are those of the unit plan (Layout): half the period outside every unit-to-unit port, thirds or quarters on the paths that pass through a unit in one cycle, 50 ps for the skew between unit trees, and port delays counted from a reference register clock pin of the unit's own tree at each corner. Slacks are in ps at the slow (WC) and fast (BC) corners after detailed routing, with parasitics extracted, and the latency is the reference pin's clock arrival after routing. The stamp is a hash of the unit's RTL, includes, flow scripts and settings, and the commit is the one the layout's folder was started from. Units past 40,000 cells are laid out at reduced sizes (`syn/pnr_units.sh`), `ak_zrd` with zone FIFOs of 8 entries. No layout was changed by an ECO or a metal change, so the tree holds no such scripts.

| Unit | Size | Stamp | Commit | Cells | Setup WC / BC | Hold WC / BC | Recovery WC / BC | Removal WC / BC | Latency WC / BC | Nets routed | DRC | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `ak_com` | full | 80ad48437d3d1e4a | d60afc1 | 7,054 | +415.3 / +759.4 | +95.4 / +16.3 | +1,747.5 / +1,853.1 | +98.1 / +20.9 | 133.2 / 64.1 | 7,081 of 7,081 | 0 | pass |
| `ak_link` | full | d6f47ad89b1ea19a | f952b7b | 13,422 | +35.4 / +258.5 | +60.0 / +15.1 | +1,350.1 / +1,658.9 | +97.1 / +17.4 | 191.7 / 102.5 | 13,340 of 13,340 | 0 | pass |
| `ak_zrd` | `FIFO_DEPTH` 8 | e42bae45f6e2295b | 43584ca | 21,270 | +47.8 / +292.2 | +56.8 / +11.7 | +1,343.3 / +1,643.3 | +93.9 / +22.0 | 191.0 / 100.6 | 21,124 of 21,124 | 0 | pass |
| `ak_xlt` | full | 5c23476a5781c915 | e911d70 | 14,185 | +56.6 / +593.4 | +78.6 / +23.8 | +1,332.4 / +1,648.6 | +166.7 / +53.5 | 278.3 / 159.5 | 14,363 of 14,363 | 0 | pass (hold repaired to 50 ps) |
| `ak_l1` | `QUEUE_DEPTH` 16 | 49eea26e23e718b4 | 0f062ca | 36,327 | +38.4 / +386.9 | +40.9 / +11.0 | +1,075.4 / +1,538.7 | +94.0 / +11.0 | 206.7 / 117.9 | 36,218 of 36,218 | 0 | pass |
| `ak_csr` | `LINK_COUNT_W` 12, `LOG_PORTS` 4, `LOG_WR_PORT` 3 | e7f629e826ae1c24 | bafcebe | 36,513 | +73.2 / +281.2 | +55.2 / +10.2 | +1,009.7 / +1,501.3 | +97.1 / +24.6 | 225.5 / 127.4 | 36,725 of 36,725 | 0 | pass |
| `ak_sto` | full | 3cb9b93af19d2c51 | 41088c8 | 18,696 | +24.4 / +359.5 | +57.0 / +4.7 | +1,209.6 / +1,576.5 | +96.1 / +12.2 | 392.6 / 238.7 | 20,323 of 20,323 | 0 | pass |
| `ak_mrg` | `QUEUE_DEPTH` 1 | d7f67316068ee916 | f529882 | 44,432 | +59.3 / +617.2 | +62.8 / +14.0 | +1,281.6 / +1,616.0 | +96.1 / +30.8 | 236.0 / 134.8 | 44,958 of 44,958 | 0 | pass |
| `ak_mon` | `HMAP_CHIPS` 8 | 3e88c98d5844e47d | 38c907c | 39,615 | +18.9 / +318.2 | +14.5 / +6.3 | +1,063.0 / +1,508.1 | +149.4 / +41.7 | 438.8 / 250.8 | 40,224 of 40,224 | 0 | pass (hold repaired to 30 ps) |
| `ak_wr` | `ENTRY_W` 3 | 9c8a01a7c5310ddb | 592ec38 | 41,648 | +11.9 / not kept | +65.6 / not kept | not kept | not kept | 341.7 / 190.9 | not kept | not kept | pass (hold repaired to 30 ps, Writer layout) |

## Known issues

Each line is a test that fails, a target that is missed, a feature or check
that is not built, or a weakness found while building the units. The failing
tests are also listed in `dv/known_failures.txt`, which CI reads.

| Issue | Reason or state |
|---|---|
| Failing tests | `top_flood_stall` and `wr_tok_every` (listed in `dv/known_failures.txt`) fail because the writer starts a close only in a cycle with no token in its token stage. The merger sends no token in a tick beat, so each tick beat leaves such a cycle, and the token floods of `top_flood_gap`, `top_flood_window`, `top_flood_slipped` and `top_flood_resync` pass. After a zone stall under a token in every other beat, though, the closes held in the stall go at about one per tick beat: in `top_flood_stall` the end markers stay 31 crossings behind the counter after the release, and every end marker from 64 crossings after it misses the bound of the interface reference (Zone outputs, Latency), the latest 1,902 cycles against 280. In `wr_tok_every` a close comes 24 cycles after it is due against the case's 15. A writer that held a close only while the token in its token stage flags the closing entry passed both, every writer unit test, `e2e_load` and every flood test, but together with this merger it made `e2e_recovery` fail: crossing 13611 ended with flags 0x0060 and a zone 7 record dropped as late, with no token near it. A burst of writer stalls for a free page (about 41 cycles in 120) grew the merger's backlog to 9 crossings, and the crossing's frame end reached the writer more than 100 cycles after its commit, past the model's grant slack (Reference model), so its latest tick cut it first. The same writer with the merger of before passed `e2e_recovery`, with about as many writer stalls over the run (3,998 against 3,779) that fell elsewhere, and no page stall is a fault under the interface reference (Free lists), so the failure lies in the model's slack. That writer is not in this tree, because the test list is not eased. An earlier writer of the same aim, with a closable bit per entry and a log hold, failed `e2e_recovery` with the same figures and missed setup in its layout (Writer layout). Every other test added for the resync, the writer lag, `WINDOW` writes, the adopt-mode reject and the corrected checkers passes. |
| Mask | The clusterizer reuses the newest mask read of a link for the later pixel items of that link on one word until a mask word is written, as the interface reference (Clusterizer and noisy-pixel mask) states, so an erroneous word that several clusters of a link use in a row is counted and logged once (`top_upsets`: `ECC_CORRECTED` 13 and `ECC_UNCORRECTABLE` 8, equal to the model's counts, `make test-top_upsets`). `front_clu_reads` counts the reads at the clusterizer's input, with the flushes of the port, and checks hand counts of directed cases: a group word with no pulse height, a flush and a resync hold between two items on one word, a word that turns uncorrectable with no write (the clusters that reuse the earlier read keep its mask and its corrected flag) and a reset (`make test-front_clu_reads`). `front_clu_load_reads` counts each link's reads from its stimulus and matches every link (link 0 11,431 reads, link 15 33,509, each bank 0.21 read per cycle with a mean queue wait of 0.97 to 0.98 cycles, `make test-front_clu_load_reads`). The resync hold has been checked on `ak_clu` alone, and whether a link enable or disable drops the word is not known, so the model counts a read that an enable change of the link may cause as possible only. The reduced-size tests (`csr_hmap_chips8_*`) run the hit map alone. The hit-map checker stops a run whose `HMAP_CHIPS` is not a power of two from 8 to 64. |
| Target-load margin | At the target load `e2e_load` passes at seeds 12 to 15, but at seed 12 a Poisson burst above one cluster per cycle over 40 crossings (crossings 16,808 to 16,850) left the merger's progress 7 crossings behind with a window of 8. A clusterizer that read the mask once per cluster, about 0.3 % more reads and a few cycles later, lost clusters there (82 mismatches, crossings 606 to 616 of the 12-bit count closed incomplete with late hits), with the merger's progress 10 crossings behind and the writer refusing the centroid unit for 141 cycles against 73 in the same 2,400 cycles. No test measures this margin, and longer runs or other seeds may reach it. |
| Reference model | The model calls a hit surely late when it is committed at least 64 cycles after its crossing's last frame end, and surely stored when 64 cycles before. This grant slack is the model's own figure, not a bound of the interface reference, which bounds no merger wait behind older heads. A link that sends old hits near one per cycle takes most merger grants and delays every other link's clusters and frame ends, and so every early close (up to 181 cycles in `top_slipped_link`). A test that crowds the merger with old heads can therefore fail wrongly, as `top_slipped_link` did before its hits were moved past their latest close. Writer stalls for a free page delay frame ends the same way: with a writer that no longer waits for a token-free cycle, `e2e_recovery` failed at crossing 13611, whose frame end reached the writer more than 100 cycles after its commit (Failing tests). |
| Layout | `make pnr` lays out one unit after another from a clean folder whenever the unit's stamp differs, and `syn/pnr_check.py` fails on a stamp other than the tree's. Every unit has a layout that passes at this tree's stamp under the unit budgets of the unit plan (Layout), as listed in Unit layouts. Two units were laid out with this tree's RTL: `ak_xlt`, and `ak_mrg` from commit f529882, whose merger RTL and stamp equal this tree's, and whose report was made again from that layout's database by the present `syn/pnr_report.tcl` and checked by the present `syn/pnr_check.py`. The other eight were laid out at earlier commits with the same stamps, and their reports were checked before `syn/pnr_check.py` also checked the clock, the delays of every port and the unconstrained endpoints, so those three checks have run on the `ak_xlt` and `ak_mrg` layouts only. The `ak_wr` row comes from a `make pnr` of commit 592ec38 from a clean checkout on another machine, whose kept output ends after its setup figure at the slow corner, so its other figures are not in this file; its check passed. The hold repair margin is 20 ps in every unit but `ak_mon` and `ak_wr` (30 ps) and `ak_xlt` (50 ps), as the unit plan (Layout) gives. `ak_mrg` (44,432 cells) and `ak_wr` (41,648) are above the 30,000 aimed at for the reduced sizes, and no smaller size was tried. Input-to-register paths of the layouts lose setup to the hold buffers that the repair puts on inputs whose minimum delay is -50 ps against the fast-corner tree: about 110 ps on `ak_cn` of `ak_mrg` and 167 ps on `ak_wr_cn` of `ak_l1`, four and six buffers. `make synth SYNTH_TOP=<unit>` synthesizes hierarchically, and its ABC run sees no port delays, so its port-path figures are optimistic: the `ak_l1` grant path had +217.8 ps there and -9.6 ps in a flat synthesis timed with the port delays. Removal is negative before placement in every unit (unbuffered reset trees and an ideal clock) and is judged only in the layouts. The rule assumes that the mean insertion delays of two unit trees differ by at most 100 ps, the logic of `ak_pdc` between units gets no share of the period (its glue registers are timed only by `make synth`), and the reference pin is chosen from placement-stage wire estimates. |
| Translator layout | The table read port reaches the table macros' address and enable pins in its grant cycle, and their clock arrives 75 to 90 ps after the reference pin at the fast corner, so those pins need the largest hold repair of the unit. Detailed routing moved their hold slack by about 51 ps from the repair after global routing: at a 30 ps margin the layout left -21.0 ps on an address pin (stamp 78c0de2358a612da). At 60 and 80 ps, and at 50 ps with 45 % utilization, the repair after clock-tree synthesis stops at the flow's buffer limit (RSZ-0060), so the margin of 50 ps leaves +23.8 ps at the fast corner and little room for a placement that moves more. The table write port no longer reaches a macro pin in its own cycle. |
| Writer layout | The writer on this tree is laid out at stamp 9c8a01a7c5310ddb with the hold repaired to 30 ps, which passed in a `make pnr` of commit 592ec38 (setup +11.9 ps and hold +65.6 ps at the slow corner, 41,648 cells). Its setup margin at the slow corner is the smallest of all units. A writer that started a close while a token waited in its token stage, with its own log hold, missed setup by -137.9 ps at the slow corner in its first layout (stamp 328f26d5ce1e80f2) and made `e2e_recovery` fail, so it is not in this tree (Failing tests). Two more writer layouts were stopped in detailed routing, to free the machine, and have no result: one of this tree's writer (stamp 9c8a01a7c5310ddb), which after global routing had -27.6 ps of setup at the slow corner, and one of the writer that held a close only for a token flagging its entry (stamp 9b50564941c692c6), which had -86.4 ps there. Both worst paths run from the late input `ak_l1_expiry_cn` (input delay 1,161 ps) through the subtraction from `close_cn_q` that decides whether the descriptor entry is free, into `close_go` and `close_cn_q`, a path that the token hold does not touch. |
| Netlist checks | `make synth` writes the stamp of the RTL beside the netlist, and `make netlist` fails when that stamp is missing or is not the tree's. The block netlist of this tree (stamp 543a62a96e74da06, results table) passed all three checks of `make netlist`. Verilator never finished the block with the ASAP7 cell models (63 minutes at 6.5 GB before it was stopped), so `netlist_model` simulates a gate-level form of the netlist, written by `dv/netlist/ak_netlist_gates.tcl`. Yosys reads each cell as the function of its liberty description and inlines the cells, while the units stay modules and the macros stay instances of the models of `dv/models`. The model therefore trusts the liberty functions, not the Verilog cell models that the Icarus checks use, and as a two-state run from random state it cannot see an unknown value. A copy of the earlier tree's netlist (stamp 604682c85a567175) with one deliberate test fault, an `AOI21x1` of the zone 1 output FIFO replaced by an `AO21x1`, failed `netlist_model` with 946 mismatches, of which the 20 listed are all on zone 1 (`make netlist NETLIST=<copy> NETLIST_CHECKS=netlist_model`). The verilation has the peak memory (8,612 MB), so you should start `make netlist` only with about 10 GB available. `make netlist-csr` passed on an earlier full-size `ak_csr` netlist with the per-unit reset copies. |
| Synthesis figures | The block synthesis of this tree (results table) is hierarchical, and its ABC run sees no port delays, so its port-path figures are optimistic, as in the unit syntheses (Layout). The path of `u_mrg` from its registered crossing number into a link's head crossing age keeps +124.1 ps before placement (the synthesis of the tree before had +180.8 ps on another path into the head ages), short of the 15 % of the period (333 ps) that the architecture asks for. The merger's layout at `QUEUE_DEPTH` 1 is the check of that path (Unit layouts). `ak_strobe` and `ak_resync_restart` are still single registers that reach several units. |
| Page waits | Records still waited for a free page in about 128 cycles of a 20,000-crossing run at the target load, 165 at period 8 and 92 in `e2e_recovery`, measured on the tree before the pick register. These counts have not been taken again. The end-marker bounds are met. |
| Formal proofs | `make formal` proves the frame FIFO (count, order and the RAM collision rule) and the merger's flow (nothing lost or duplicated, order) and oldest-first rule by induction. The merger's flow proof uses Bitwuzla (81 to 86 s in `make formal-mrg_flow`), because Yices did not end its induction step within the 1,500 s time-out once the merger gave a waiting token its turn. Its new helper assertions of the tick flags against their counts restate the RTL and only strengthen the induction, and the one of the tick count as the sum of the old and new-run counts is a real invariant. Neither merger proof covers tokens. The store subsystem's ownership and window properties are proved only to depths of 20 and 22 cycles. The earliest return of a chain to a free list comes at step 38, so these depths do not cover a page's whole life, and neither a depth-40 run of the ownership proof nor PDR on the ownership and window proofs finished in the time that `make formal` allows (store harness guide, Proofs). `store_event` ran to depth 22 and failed at step 19: with the proof's 4-entry trigger queue, an accept that found every entry held while the only queued entry left for the reader was counted on that entry too late, and its overflow event was never sent. The trigger unit now counts it on the reader's pending overflow events, `harness_overflow_q4` passes, and `store_event` is proved to depth 20 in 472 s (`make formal-store_event`); depth 22 did not finish within the 1,500 s time-out. The event bound is not proved, because its figure is at least 96 ready cycles after an event's start, beyond every depth the store proofs reach. The harness tests check it against the readout latency of the interface reference, and their longest event took 35 ready cycles. The store proofs drive no tokens, no tick mask and zero hit bits beyond the crossing and zone code. `ak_wr` keeps `CN_W` at `CID_W + 2`, so 16 descriptors need 64 crossing numbers. |
| Coverage | `make check` builds the tests with coverage and runs `make coverage` on that run. The lock-offset covergroup now takes the offset as an argument at the lock edge, because the clocked covergroup read the bound offset as 0 in the coverage build of the front chain, and `e2e_one_link` hits `offset_17`. The bins of `cg_kind`, `cg_cluster` and `cg_age` are hit, but whether the values that those clocked covergroups sample are right has not been checked. The three remaining known misses are listed in `dv/coverage/known_misses.txt` with their reasons. The top-level stimulus no longer depends on the build: every stimulus source of `tb_ak_pdc` draws from its own generator seeded from the test seed and its name, and `top_stim_match` compares the stimulus logs of `top_mixed` and `top_mixed_sva` (the shared coverage build and the build with every checker bound) line by line. The plain and the coverage build gave byte-identical stimulus logs of `top_mixed` at seed 44 (2,410,553 lines) in a run made once. Every unit testbench but the store harness's now draws from per-source generators (test plan, Random stimulus). The harness testbench was converted too, but its new stimulus no longer filled the writer's late set, so the harness build's `c_late_full` went unhit and the local CI run failed its coverage check. The conversion was taken back, and the seven harness tests, run again on the shared `$urandom` stream, pass, with `harness_stall` filling the late set 37 times. `wr_late_full` fills the late set of the writer's own testbench on purpose. and the two checkers that make a free choice (`ak_lrx_fifo_sva`, `ak_mrg_flow_sva`) draw from a checker LFSR seeded from the test seed and restarted at reset. The top-level limit cases still drew from `$urandom` through the package's free `draw` and now use the test's generator. The package keeps its free `draw`, `chance`, `uniform` and `poisson`, which no file calls. The new stimulus changed `harness_full`'s figures (store harness guide) and made `lrx_overflow` reach its merged token only by chance, so that test now fills the FIFO until a token is pending. The mutants were run again on the new stimulus (Mutants, below). |
| CI time | This tree's full run (results table) took 8,866 s of processor time, over the 7,200 s target, so on 2 cores it needs at least 4,433 s of wall time. The flood tests of closes after a stall, of the error log and of a resync added about 60 s, and the resync comparison's second model run adds some seconds to every resync test. `top_lag_stall_long` takes about 300 s alone. On a loaded machine the proofs may still reach their time-out. |
| Top-level checks | One build binds every checker of `dv/sva` and runs `top_mixed_sva`, `e2e_load_sva` (2,000 crossings), `e2e_recovery_sva` (8,000 crossings), `top_starve_banks_sva` and `top_lag_records_sva`. Its build took 1,268 s of processor time (`make build-model-top_mixed_sva`, at a load average of 18 to 33). In such a build an earlier tree's `e2e_recovery` fired `a_free_taken` (a free command waited 18 cycles). The cause was in the writer: while an expiry free waited for the expiry-mark register, the free-list manager saw no free and let a pop into the bank that the free was about to write, so the free then also waited for that pop. Pops now stay out of the splice bank while such a free waits, and `wr_free_wait` checks every take against the bounds of the interface reference (Expiry), `STARVE_LIMIT + 2` cycles or `STARVE_LIMIT + 4` while several requests are starved in the splice bank (1,313 frees, 1,021 of them held for their mark). `a_free_taken` cannot see the banks and checks only the wider bound. The wait for the expiry-mark register itself is not in the reference's figure, and by reasoning it can last about 11 cycles, so a `STARVE_LIMIT` below about 10 could break the bound on it alone (not tested). The planted test bugs of `dv/mutants/planted_tests.patch` (the quiet reset never asserted, and `CTRL` written with `COUNTER_CLEAR` instead of `RESYNC`) were run on a worktree copy: `top_reset_first` failed 30 of its equality checks and `top_resync_first` 9, so both were caught. `BUILD=build dv/mutants/planted_tests.sh` repeats it, in 6 minutes with a warm compiler cache (38 minutes for the first build on the loaded machine). The latency check of `top_mixed` leaves out end markers whose bound meets a zone stall or that tick within 8 stall lengths after one (8 is the testbench's own figure). The reference bounds end markers only while every zone output is ready and the store runs at its budget rates, and gives no bound while the backlog of a stall drains, so these end markers are reported and not checked. In a run of `top_mixed` on this tree (passing), 491 of the 5,696 end markers whose bound meets a stall and 427 of the 8,464 that tick after one ended came later than 172 cycles, the latest at 253 and 233 cycles. If the bound is meant to hold as soon as every zone output is ready again, those 427 break it. The in-traffic `ERRLOG_CLEAR` of `top_clear_first` reads the log 8 crossings after the clear and compares every entry with the model. `top_link_midframe` passes since the model lets a link disabled while its clusters are on the way to the writer leave the progress at once, so those clusters may be stored or late; its `LATE_HITS` bound is therefore 0 to 146. `top_masked_links` is written for `masked_every_link` and the burst of clears in `top_clear_first` for the counter clears at a close and at an event; no coverage build has confirmed the hits. The return of a chain after expiry is now checked in that build by `ak_pdc_chain_sva`, bound into `ak_pdc`. `ak_l1_sva` already ran there, but it sees only the trigger unit's share of the bound (the engine's pass and the writer taking the free command), while the splice write that puts a chain in a free list is made by the writer's free-list manager, and no checker followed a handed-over chain from its trailer. In `top_mixed_sva` 4,300 expired chains were in a free list at most 42 cycles after their due edge and in `e2e_load_sva` 998 at most 36, against 108. Neither run hands a chain over, so the handed-over bound was only run on the arguments of `top_expired_read` with this build, where the one chain was returned before its trailer left. The splice check of `top_upsets_free` assumes that a spliced page is not popped again before the run ends. In `top_starve_default` a handed-over chain was back in a free list 3 to 6 cycles before the trailer of its event was transferred (crossings 61, 82 and 142), which the interface reference (Expiry) allows once the event's last record has been read. The handed-over check enforces the upper bound after the trailer. `top_starve_banks` counts starved requests from the testbench's probes of the store requesters, because the ports do not show the banks, and it does not check the order among starved requests refused in the same cycle. `top_lag_records` compares loosely: the model leaves the crossings around the zone stall undecided, so the test checks that the records seen are a subset of the model's and that every missing one is flagged, and only the first crossings of the catch-up carry records, because a link FIFO cannot hold frames for 1,000 crossings. Its checks add allowances that the reference does not give (2 cycles from strobe to due edge, 2 cycles for the `STORE_USED` read, 4 crossings of descriptors between writer and zone reader). `ak_l1_sva` now numbers accepts from the accept port alone, where it took the expected number from the trigger unit's own stage-2 register, and on a copy of the RTL whose numbering ignored the restart it fired in three tests where the earlier checker stayed silent. |
| Trigger unit | The readout and expiry bounds of the reference assume no ECC error. While several requests are starved in one bank at once, each store grant in them can take two cycles more, and the reference gives the larger bounds (`98 + (STARVE_LIMIT + 3) * N` for the readout, `52 + 4 * STARVE_LIMIT` from the due edge to the free list). The free-take, expiry-pass and event bounds are checked by `ak_pdc_chain_sva`, which sees the programmed `STARVE_LIMIT` and the store's starved requests and bounds each wait by the largest limit held during it. It takes the wider bounds whenever any bank held two starved requests at once during the wait, which is wider than the reference needs. The trigger-unit and store-harness testbenches do not bind that checker, so they no longer run those three checks. `dv/e2e/ak_e2e_trig_check.py`, the bank watcher of `ak_e2e_trig_cases.svh` and the event bound of `ak_store_harness_sva` still take the limit at one instant, which no test that writes the limit reaches. Between two accepts that take an entry, at most 1,023 accepts that take none are answered, and every further one gets no event, is counted in `ACCEPTS_LOST` and is logged (`l1_lost`, `csr_accepts_lost`, `top_accepts_lost`). A lost accept that finds the trigger unit's one log register still waiting is counted in `ERRLOG_STATUS.LOST` instead (`l1_lost_drop`: 300 lost accepts beside a walk's 14 corrected records, 286 logged and 14 dropped). Accepts counted on one queue entry or among the reader's pending overflow events keep one restart break, so the accepts counted after a restart are numbered from 0 (`l1_restart_count`). Step 7 of a resync waits until the trigger unit has started the event of every accept sampled before the resync began, so a count never holds two breaks (`l1_restart_twice`, `a_restart_unbroken`). With a full queue and 1,023 overflow events owed this adds about 2,110 cycles, worked out from the reader's rate and not measured, and the interface reference now states the 40,000-cycle bound of steps 1 to 7 only for at most 1,055 owed events. Accepts faster than one per 2 cycles over a long time can owe up to 33,791 events, which needs more. A stalled readout now holds a resync until every owed event has started. How `ak_wr_cn` moves around a resync restart in the block has not been checked, so the lag wrap count is cleared there. After the 2,200-crossing zone stall of `top_writer_lag` the writer closes the empty crossings it lags behind about one per 1.25 cycles until it is 1,024 crossings ahead of the expiry engine, and then one per 7 cycles at the engine's pace (n - 1024 rule). The reference now bounds the gap between end markers of such a catch-up at 56 + 2 * STARVE_LIMIT cycles plus one per record, and the test measures at most 10 cycles less records, with all 19 of its events within the readout bound (worst margin 84 cycles). The catch-up bound was only run with crossings without records, and the test does not check the point from which the reference applies the end-marker bound again. The writer-lag wraps and both lag levels are judged from the registered lag and the step read from the low bits of the crossing difference, which relies on the lag moving by at most one per cycle outside a restart (`a_lag_move`, `a_lag_restart`), and both levels now hold at the step from 4,095 to 4,096, where they dropped for one cycle before (`l1_lag_range`). The wrap flag is dropped from the first cycle of a resync, as the checker's count is (`l1_lag_resync`), and `l1_lag_jitter` wraps the lag up and down in consecutive cycles around three multiples of 4,096. No test wraps the expiry engine's age up and down in consecutive cycles; `l1_age_long` moves it one way only. |
| Descriptor table | The writer now holds a close back for at most 7 cycles in a row (`AK_DT_CLOSE_HOLD_MAX`), whatever the read traffic, and `wr_desc_close_starve` reaches that figure with late flags of two crossings in every cycle (a close waited 28 cycles before the change). The bounds come from the exhaustive search of `dv/wr/desc_port_bound.py`, which `make check` runs as `wr-desc-port-bound` against the figures of the include file. The search assumes that the turns grant every other requester at most once while a read waits and that trigger-unit and APB reads never write back, which has not been proved against the RTL. The table checker restarts its close-hold count while the zone FIFO is full, so it is weaker than the RTL rule. In `top_slipped_link` early closes came up to 181 cycles after the earliest close the model allows, because merger progress waits behind the slipped link's older heads, which the reference does not bound (Reference model). |
| Writer log port | The writer's entries wait in a 16-entry queue (`ak_wr_log`), and `wr_tok_burst` logs every token with at most two waiting. The error log takes the writer's queue ahead of the other sources, so a writer entry that leaves `ak_wr_log` is lost only at a full log (`csr_errlog_sources`). While the writer sends an entry in every cycle the other sources wait, and a third entry of one of them in that time is lost. `wr_log_full` fills the writer's queue with tokens of closed crossings and corrected table and free-list results, and checks its drops against a model of the queue. `top_flood_log` raises 491 incomplete closes and 14,080 tokens of closed crossings at the merger's rate with the log read back to back: 3,713 entries are read, `LOST` counts the other 10,859 exactly, and the writer's queue drops none. |
| Translator | A shadow write while a swap is pending is refused with PSLVERR. If the control unit's and the translator's pending flags ever disagreed, for example after an upset, a write could be dropped without PSLVERR. At full merger load a table read waits up to 18 cycles, and the scrubbers get no cycle while lookups run back to back. A pending swap takes the close of `S - 1` only while the writer lag is below its limit, so a close of `S - 1 - 4096` no longer ends it (`mid_xlt_swap_lag`). During a resync the lag is counted again from the two 12-bit crossing numbers (interface reference, Writer lag), so there a close of `S - 1 - 4096` with the writer 4,096 or more crossings behind can still end the swap early. No test reaches that case. When the close of `S - 1` came with the lag at its limit, the swap ends once the counter has passed `S + 2047` with the lag below the limit, when the writer has closed `S - 1`, so a cluster below `S` that is looked up later is late whatever copy it reads; this was run only at the translator's ports (`mid_xlt_swap_lag`). A cluster that waits at the input, or behind it in the merger's output slice, keeps the copy judged when the wait began, from its crossing against `S` alone, so a stall of any length leaves it on its own copy (`mid_xlt_swap_hold`, which holds clusters while the counter runs more than 4,096 crossings past `S`). At the block's ports `top_stall_swap` requests a swap during a zone stall of 4,300 strobes and finds every one of the 208 clusters below `S` and 1,413 clusters from `S` on that reach the zones on the copy the reference gives, none on the other. That judgement rests on the merger's head age limit of 1,984 crossings and on its output slice holding at most two beats (unit plan, Data path). |
| Untested paths | `top_scrub_drop` now places a single upset on each unwritten slot of a page popped for the writer in the last W + 4 crossings (slot 0 from 8 cycles after the pop), as the store scrubber is about to read it, so that record writes land between scrub reads and their write-backs. At seed 44 it placed 189 upsets, 153 were written back and 21 dropped, and every dropped word holds a record that the model expects. The test fails when no write-back is dropped, and a run of fewer than about 2,500 crossings places none. It tells a dropped write-back from the scrubber's state and port signals, so its detection rests on internal names. `top_scrub` reaches the dropped write-back in the mask, and `wr_desc_scrub` in the descriptor table's unit test. |
| Store access | Each bank applies its granted access to the RAM one cycle after the grant, and reads still return 3 cycles after it. `ak_sto_sva` is bound to the grant-cycle access signals, so no checker watches the registered access, and a write granted just before reset is dropped, which the initialization sweep covers by rewriting every word. A backdoor upset of a word whose write still sits in the access register is overwritten by that write, so the top-level upset log can record an upset that never reached the array (rare, not counted). The writer's free-list manager holds a retiring list's pages for one cycle before its counts and adds them back at `STORE_USED` and `RETIRED`, so both count the list from the cycle after the return (`wr_upset`, `wr_upset_traffic`); a design review found that the first version of this hold let `STORE_PEAK` miss up to a chain's pages, and that was mended. |
| Writer counts | The free-list manager drives `ak_used`, `ak_retired` and `ak_store_peak` from registers, with both counts and the peak compare formed ahead for all 16 sets of lists that may retire in a cycle, so the late pop return only selects. A side-by-side random bench of the old and the new manager (57 runs, 12.6 M cycles, not committed) found no difference in any output, and a SymbiYosys comparison at 8 pages ran to step 19 only. This cost about 5,400 cells of the writer, and `ak_store_peak` is read by nothing in `ak_pdc`, whose control unit keeps its own peak. The structure relies on synthesis not moving the select back behind a shared adder, which only the timing report would show, and it assumes exactly four free lists. |
| Writer progress | The writer's progress compare is exact however long no progress comes (unit plan, Writer, zone reader and trigger unit). `wr_prog_silent` sends no progress at all for 8,302 ticks at W 8, through two wraps of the crossing number, and every crossing closes at its latest tick with the link in its mask. `wr_prog_hold` sends none for 4,216 ticks and then moves it to a recent crossing, after which 217 crossings close early. A progress that arrived 2,048 or more crossings behind the writer's current crossing would still be misjudged, but the merger never sends one, because it bounds the progress to the 31 crossings before the newest tick sent (interface reference, Merger). The stale mark adds one flip-flop and seven gates behind registers, none on the paths into the descriptor table macro or the close registers. |
| Token log after a long range | The writer takes a token's first crossing as closed when it lies 1 to 4,063 crossings behind the oldest crossing not yet closed, or is that crossing and has been cut. The only first crossings that lie ahead of it are open ones, at most 32 ahead, and under the head age limit a first crossing is at most 4,030 behind it, so the judgement is exact. `wr_tok_long` sends ranges of 2,046 crossings whose first crossing lies 2,078, 4,029 and 4,030 behind and checks their three log entries, and sends tokens on the newest of 31 open crossings, which leave none. No block-level test sends such a late range. The judgement adds about ten gates that end at a register of the token stage. |
| Uncorrectable descriptor | A quarantine whose descriptor is uncorrectable now adds nothing to `RETIRED` and is logged with the crossing id, as the interface reference (ECC) states (`l1_ecc`, `wr_quarantine_unknown`, `top_upsets`). Every quarantine also leaves an entry of the trigger unit (cause 16, source 21) beside the writer's, which the reference does not name. The reference does not say which record of a page gives a walk its link: an uncorrectable record in slot 1 did not cut the walk in `top_upsets`, so a chain quarantined with a correctable descriptor is not reached at the top level. |
| Long backlogs | Waits of more than 255 crossings and losses of more than 2,047 frames recover without a resync (`front_prs_long_wait`, `front_prs_long_loss`, `top_link_backlog`). A loss that falls short of a multiple of 4,096 frames by less than the age of the next marker recovers too, because the parser keeps `e` stale for the rest of the pending state; `front_prs_long_loss` runs it for a link 21 crossings behind that loses 4,090 frames, and no top-level test does. The receiver's frame-too-long log entry is checked in `top_counters`. |
| Error log | Receiver causes and the parser's time-stamp errors on open crossings leave no error-log entry, because the writer logs a token only when its first crossing has already closed (interface reference, Counters, error log and interrupt). The good-frames counter lags a marker by more than 5 cycles, and the reference gives no bound. A drop in the writer's log queue is registered in `ak_wr_log` and again in the control unit, so it shows in `LOST` from the third cycle after it, where the reference says the second, and a drop in the cycle before the `CTRL.ERRLOG_CLEAR` cycle is counted after the clear, where the reference says it goes with it (read in the RTL, not tested). |
| Review cases | R29 (several starved requesters on one bank) is answered in the reference and tested by `store_sto_starve` and the store checker. The test reaches three starved requests at once, the most the arbitration allows, and not five, because the scrubber is never starved. R30 to R36 on the pipelined descriptor table and the page pick are answered in the reference and tested (design review). |
| Mutants | All 30 rows are drawn. Rows 7 and 19 are waived (register reset values that nothing reads before it is written). Rows 14 and 25 are proved equivalent with eqy, and row 30 (the reset value of `ev_cn_q` in `ak_l1_reader`) by k-induction in SymbiYosys on a miter of the gold and the mutated trigger unit, which now also compares the writer-lag registers. The mutants are built without coverage and no longer share compiled objects with the test builds. After every unit testbench moved to per-source generators, `dv/mutants/run_mutants.sh` on commit 505e11e gave 25 killed, 2 waived, 3 proved equivalent and none surviving, as before. |
| Merger | `mrg_mixed`, which CI runs at seed 23, fails at seeds 12 and 38 of 40 run by hand: in one cycle of each run no cluster left while one waited (19,908 of 19,909 and 10,301 of 10,302 cycles filled). Not analysed. `mrg_reset` failed at seed 2, where a reset landed in the drain, because the testbench wanted a progress beat after every reset. The reference owes none while no pointer advances, so the testbench was fixed and `mrg_reset_drain` puts a reset in the drain at a fixed seed. Seen from outside, the merger appears to take its reset pointer from its crossing input rather than start at 4,095, which is harmless in the block, where that input is 0 at release (inferred, not checked in the RTL). The merger passes at most one token per beat and none in a tick beat, so a link that has really slipped, with one token per hit, takes merger bandwidth. A token wanted in a tick beat takes the next beat, in which ticks and repeated ticks wait, so a tick waits at most one beat for each tick ahead of it (`mrg_token_flood`, `mrg_token_wait`). Oldest-first is exact up to 31 crossings of age, and older heads are ordered by the tree. A hit sent after progress claims its crossing but before the close is judged late by the writer; the merger never sends one, and the formal store proof leaves it out. The link heads and completion pointers are aged against the merger's registered crossing number, one cycle behind a strobe for every head alike. The pointers, masks, progress, tokens and ticks are exact only while the crossing number holds or steps by one per cycle outside a restart, which the counter of `ak_csr` does but no block-level check asserts. A bounded comparison with the previous merger (a design review, not a test) showed two order differences: a head of age 31 leaving the top age class for one cycle, which then goes to the truly oldest head, and, for one cycle after a restart, heads queued before it from crossings near the wrap, which both versions misorder; whether the drain before a restart makes the second unreachable has not been checked. The tick masks compare the late `ak_cfg_window` input only in 5-bit compares against the low bits of each link's registered distance behind the last tick sent. No progress beat goes out in the two cycles after a restart, a reset or the reload of a newly enabled link, which comes one cycle after its enable, while the progress stages still show the distances from before the reload (`mrg_restart_zero`, `top_resync_zero_again`, `top_resync_zero_wrap`). The enable part has no test that fails without it, because the unit testbench never sends a frame end of the current crossing. Head ages and the cluster tree lag a restart's jump of the crossing number by up to 3 cycles, which affects only the order of heads, and the resync waits for an idle merger before the mark, so none exist then. The merger's count of repeats owed after `WINDOW` writes is still 6 bits (Window writes). In a zone stall the merger drops every head that reaches 1,984 crossings of age and holds the frame ends behind a drop (interface reference, Long stalls). The unit testbench numbers crossings without wrapping, so its pointer bounds, masks and progress checks stay exact through any stall, and it follows the drops by probing the merger. `mrg_stall_hold` and `mrg_stall_wrap` hold the output for 2,600 and 4,300 crossings with traffic on every link (1,732 and 6,303 clusters dropped and counted), `mrg_fe_bar` holds one link's cluster through 2,100 crossings and checks the frame end released after the closing tick, `mrg_token_wait` sends error tokens through a 300-crossing hold (18 left while younger ticks waited), and `mrg_long_stall` lets link 0 send clusters from the release on (1,950 dropped). On the RTL before the age limit, `mrg_stall_hold`, `mrg_stall_wrap` and `mrg_fe_bar` failed on a tick that declared a held link complete, and `mrg_token_wait` on a progress 344 crossings behind the last tick. In the cases that hold with traffic, a head more than 31 crossings old was overtaken up to 25 times, so they allow 32 (16 elsewhere). A frame end behind a drop waits for the tick 31 crossings past the dropped crossing, whatever the window. A link that sends nothing for 64 crossings after a drop in a stall waits for the last tick sent to be 2,017 crossings old or less (interface reference, Long stalls), which can be later than an exact 48-bit record of the dropped crossing would allow. Progress no longer waits for the repeated tick of a `WINDOW` write, and a token waits for it at most one beat. The progress is formed from the pointer distances, so the oldest-crossing tree now orders only cluster heads past 31 crossings of age; `mrg_old_order` checks that order (21 of 383 such grants passed an older head, which the tree sees a few cycles late). At `QUEUE_DEPTH` 1 the merger's layout has 44,432 cells, against 31,977 in the layout of the merger before the pointer distances and drops, above the 30,000 aimed at for the reduced sizes; no smaller size was tried. Its first layout under these budgets missed setup by -85.95 ps after global routing (the enable port into the distance loads, 509 endpoints), and the registered enable and head ages took it to +27.1 ps after global routing and +35.8 ps after detailed routing. The layout of this tree's merger, with the token turn, passes setup by +59.3 ps (Unit layouts). A link enable reaches the pointer logic only through two registers, so the reload of a newly enabled link comes one cycle after the enable and loads the crossing before the one current at the enable, and the link counts in the mask and the progress from the cycle after the reload. A link enable or a resync restart after a drop reloads the pointer and ends the frame-end wait, so the dropped crossings then close without that link in their masks, as the reference's enable rule states; a design review showed it in the unit testbench with an enable during a stall. The beat in the merger's output register is not dropped at the age limit: in `mrg_stall_hold` a cluster left it 2,600 crossings old. The writer judges it exactly, because its current crossing stalls with it, and the translator no longer relies on the age limit to end a swap (Translator). |
| Resync | Steps 1 to 7 end at every strobe period from 8 to 64 (`top_resync_periods_p8` to `_p64`), and every crossing ticked before the restart gets its end marker with the resync flag, at most 28 cycles after its tick (`top_resync_markers`, `top_resync_periods_p8` to `_p64`). Every top-level test with a resync checks that each crossing ticked before a restart, or open at its write, has exactly one end marker on every zone output, in order, those ticked in the resync with the resync flag and no records (`e2e_resync`, `top_resync_first` and `top_mixed` check about 3,750 each). `top_resync_again` chains ten resyncs, each written 0 to 40 edges after the previous marked strobe: a write on the marked edge is ignored, and one at the next edge or later starts a new resync with the hold kept high across the restart (`csr_resync_again`). Every restart has its end markers and no event was reported twice, but whether one of those resyncs reached step 3 within about 30 cycles of its restart, where crossings of the old run that finish then could be reported to the trigger unit again (by reasoning), was not measured. No test samples an accept on the edge of a write one edge after a restart. A restart with the old run's tick of crossing 0 still on its way passes at top level (`top_resync_old_zero`). A repeated end marker of an old crossing 0 just before the new crossing 0 has the same id, so the end-marker check takes it for the new one, and only the model comparison rejects it. A new-run cluster waits behind the old ticks of a restart, which is right only because the resync waits for an idle merger before the mark. No proof covers the restart path or `WINDOW` writes, because the proof wrappers keep the window constant and tie the restart low. |
| Window writes | A `WINDOW` write applies from the next tick. A crossing that a lowered window closes, or that closes at its tick within one strobe period of the write, is flagged incomplete unless the progress had reached it, so it can carry the flag with all its records, as the interface reference allows (`top_window_lower`: 38 of the 93 crossings open at eight writes flagged, no record missing from an unflagged crossing). Such a crossing whose mask is zero leaves no error-log entry. The merger's and the writer's counts of repeated ticks are 6 bits, enough while fewer than 63 ticks are on the way between them, of which about 20 fit. |
| Writer lag past a counter range | After a zone stall of 4,200 crossings the writer catches up in order (`top_lag_wrap`: worst gap between end markers 7 cycles against 88, lag back at 0 or 1 by cycle 64,277). That test stops the strobe during the catch-up, and `top_lag_wrap_running` keeps it running at period 8: the lag was back at 0 or 1 22,175 strobes after the release, the worst gap was 10 cycles against 88, and the worst end-marker latency after the return 61 cycles against 136. The return is inferred from end-marker times, because the lag is not visible at the ports. The margin is thin: the writer closes a crossing without records in about 7 cycles at the engine's pace, against a strobe every 8, so a catch-up at period 8 with records, scrubbing or table reads in it, none of which was run, may gain nothing and grow to the lag limit. The lag, the merger's waiting ticks and the expiry engine's age are counted in 48, 48 and 49 bits (interface reference, Writer lag). `top_lag_stall_long` stalls the zone outputs for 65,664 strobes at period 8, a lag of at least 65,600 crossings, then runs the strobe at period 64: 74,744 crossings ended on all eight zones in order, the worst gap 7 cycles against 88, the lag back at 0 or 1 7,938 strobes after the release, the worst end marker after the return 110 cycles against 136 (235 s of processor time), where the writer stopped after crossing 73,546 before the mend. Its model comparison checks nothing in the stall, because the model leaves every crossing from the stall on unpredicted, and every check is in `ak_e2e_window_check.py`; it sends no accepts. Counts past 2^48 - 1 wrap, which the interface reference puts outside the block's range, and bits 17 to 47 of the counts are checked only by lint and reading. The trigger unit's wait for an accept's crossing to close compares crossing numbers modulo 4,096 and relies on the lag limit, and `l1_wrap` leaves out the accepts that would reach that case. At period 8 the engine passes a crossing in about 7 cycles, so it gains only about 0.15 crossing per strobe. The merger drops a head that reaches 1,984 crossings of age, counting dropped clusters in `LATE_HITS`, so a cluster held through a stall never leaves with a crossing number that names a newer crossing (`mrg_stall_wrap`). In a first version of `mrg_long_hold` in which every link sent clusters during the drain, a head 540 crossings old was overtaken 17 times against the test's limit of 16 (oldest-first is exact to 31 crossings of age, see Merger), so the test lets one link send until the ticks have drained. |
| Checkers | The four checkers that fired on input that the interface reference allows now follow it (`top_chk_rx_disable_sva`, `top_chk_scrub_lower_sva`, `top_chk_starve_max_sva`, `top_chk_starve_change_sva`, each failing on the old checker), and each still fired on a fault planted in a scratch copy of the RTL. Not every handshake checker has been read against the flushes of a resync. `a_wait_judged` of the translator checker restates the hold of the copy judged at the start of a wait rather than checking the judgement, and a scratch copy that ignored the beat behind the waiting one passed it; `mid_xlt_swap_hold` failed that copy. `a_close_tok_flags` of the writer checker (no close while a token in the token stage flags its entry) cannot fail on this tree's writer, whose close waits for any token in that stage, and the exact flag checks of `wr_tok_every` carry the check. |
| Front end | The mask port sends requests against 4 credits into 4-entry queues per link. `ak_mon` registers each request before any decode and drives each bank's RAM in its grant cycle from registers, so a read on a free bank is answered three cycles after its request as before, its credit comes back two cycles after the request, and the answer one cycle after the credit. Four credits keep one read per cycle going while a read waits at most one cycle for its bank, one cycle less than before the port register: 200 items on distinct words took 199 cycles at bank waits of 0 and 1 and 224 at 2 in a probe of `tb_ak_clu` (not committed), and `front_clu_load` gave the same FIFO peak and frame-end delays as before. The mask part is about 20,200 cells for the sixteen queues. The mask columns of the top-level stall report (`ak_e2e_stall.sv`) count request and credit in one cycle and no longer mean anything; the report only prints. `tb_ak_mon_mask` now keeps several reads in flight per port and bursts 64 reads from one port and from two ports on one bank. `make front-port-paths` treats memories as breaks in a path. The parser sets the quiet bit of a rejected marker's frame end only when its marker queue is empty, which holds if a rejected marker in adopt mode never queues items (by reading, not tested). |
| Link re-enable | In a first version of `top_flood_window` the links were disabled and enabled again 3 cycles later while each was sending slipped frames, and three links stayed slipped after the enable and one counted a malformed frame. A parser that still holds a frame at the enable may adopt it afterwards (not analysed). The interface reference does not say what a link does with a frame that spans a short disable, and the test now keeps the links disabled for 24 crossings, so no committed test runs that case. |
| Time-stamp slips | A slip that coincides with a frame loss is flagged only once, as the interface reference states. |
| Chance sync match | The sync pattern appearing across two data words costs a frame and is flagged. |
| Corrected mask word on a removed hit | A hit that the mask removes leaves no cluster, so a corrected error in its mask word flags no crossing. The read is counted and logged. |
