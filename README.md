# Lobby-VDEC

Lobby-VDEC is an H.264/AVC High Profile 4:2:0 8-bit progressive video decoder
subsystem for a video-analytics SoC. The host driver parses SPS and PPS,
manages the DPB and queues one descriptor per picture; the block decodes
everything from the slice header down and writes tiled pictures to memory. It
has a 32-bit AXI4-Lite register port with an interrupt and one AXI4 master
(256-bit in the full build, 128-bit in the edge build), on one clock, with a
target of 425 MHz on ASAP7.

```
 s_axil --> lv_regs <--> lv_sched ---------- dispatch ----------+
    irq <--'              |   |                                  |
                          |   +--> lv_ed x4 -------------> lv_engine x2
                          |        bsr, slice_hdr,  record   rec_rd, mvd, ref_fetch (L1),
                          |        cabac | cavlc,   rings    inter, iqit, intra, deblock,
                          |        rec_wr           (DRAM)   writeback + rc_comp
                          |           |                 |          |      | tile reads
                          |           |                 |          |  lv_rc_decomp x2
                          |           |                 |          |      | sector reads
                          |           |                 |          |  lv_l2 (8 banks, RWS)
                          +-----------+--- every memory port ------+------+
                                           |
                                     lv_axi_fabric --> m_axi (AXI4)
```

Entropy decoding is decoupled from reconstruction through syntax-record rings
in memory. Two reconstruction engines decode two pictures at once, and an
engine that needs rows the other has not written waits on a progress fence.
In the full build each engine writes a lossless compressed copy of its picture
beside the raw planes, and reads its references through a decompressor and a
shared 256 KB L2, where reference-window synchronization keeps the two engines
of a synchronous pair close together. The design is specified in
`doc/interface.rst` (ports, registers, descriptor, status, buffer layout,
records, compressed format, frame-parallel protocol, errors) and
`doc/units.rst` (interfaces between units); `doc/design_review.rst` keeps the
review findings and the tests that cover them.

## What works

| Feature | State | Shown by |
|---|---|---|
| I and P pictures, CABAC and CAVLC, 4x4 and 8x8 transforms, intra 4x4/8x8/16x16, scaling lists | Frame-exact against ffmpeg at 200-cycle latency and 80% ready | `make test` (top_i_*, top_p_*, top_slices, top_qp18, top_qp_range, top_odd_size, top_one_mb_wide, top_max_width, edge_*) |
| B pictures: every B MB type, spatial and temporal direct, B pyramids, long-term references, 8x8 transforms and scaling lists in B | Frame-exact against ffmpeg on two engines, CABAC and CAVLC, full and edge builds; ERRF_COLOCATED only from quadrants that take direct motion | top_bframes, top_b_*, edge_b_col_quadrant |
| Weighted prediction: explicit in P and B slices, implicit in B slices | Frame-exact against ffmpeg; explicit B weights come from the project's own slice writer | top_p_weightp, top_b_weightb, top_b_explicit, top_b_explicit_ref, top_b_long_term |
| Reference fetch: one four-way L1 of 256 tiles shared by both lists; each miss takes a 7-bit read ID from a pool of 112, and a table names the line it reserved, so fills land in any order; a picture ends only with every ID back; one to three window rows a beat | Window rows match an independent model with fills answered in order, youngest first and at random, with sets whose ways are all held, under a fence and through aborts with reads parked and cancelled; the fence rule and the engine's start on an idle fetch are proved | test-ref_fetch, test-ref_fetch_reverse, test-ref_fetch_random, test-ref_fetch_abort, test-mc, `make formal` (F1), `make formal-long` (F1-start), `make model` (lv_l1fill) |
| Inter prediction of one to three window rows a beat | Sample for sample against an independent model at every fraction, partition size and weight mode, within 48 cycles for a bi-predicted 16x16 MB, 96 for B_8x8 at every sub-partition size and 192 for a level-limited pair; the reference fetch sends one to three rows a beat but still checks one tile a cycle per lane (known issue 2) | test-inter, test-mc |
| Reference path by read ID: the decompressor keeps one entry per ID and parks header misses per header cache entry; the L2 returns each read by ID as soon as its sectors are valid, with a requested bit per sector, fills to the segment's data end, per-bank retry queues and a return buffer per port; recompression; on by default in the full build | Every full-build stream test runs with both on and matches ffmpeg, with the memory model reordering across IDs; the units match the format and L2 models with answers in random order and every ID in flight, tiles parked on one header line and overtaken, aborts with IDs parked, AXI errors on header and data fills shared by both ports, invalidation with fills in flight, a stalled port beside a free one, and bank spread at 7,680 wide | test-l2, test-l2_uncached, test-rc, test-rc_decomp, top_rc, top_rc_toggle, err_garbage_ref, err_abort_parked, top_reset_l2, `make model` (lv_byid) |
| Reference-window synchronization | Eligible pairs throttled and compared with ffmpeg, dependent and asynchronous pairs never blocked, thresholds 0 and maximum | top_rws_dependent, top_rws_thresh, test-l2 |
| Full build (4 entropy decoders, 2 engines, 32 contexts) and edge build (1, 1, 16, 128-bit, no L2 and no compressor) | Both lint and decode; one-engine full builds also under Verilator and from a random start state | `make lint`, top_multi_ctx, edge_*, top_b_edge, top_one_re_* |
| Scheduler: rejection, status ring, flush, sync and async dispatch, fences, buffer reuse hold, watchdog and abort fill; a flush only of an enabled context, whose rings stay fixed until it ends; each descriptor entry read once, so software may reuse it as soon as RC_DESC_CONS passes it; buffers, bitstreams and rings ending exactly at 2^40 | Status entries match the scheduling reference model; a host that flushes a disabled context or rewrites its rings mid-flush gets no status write outside the ring | err_*, top_sync_modes, top_multi_ctx, err_flush_admit, err_flush_hostile, top_desc_reuse, err_desc_flush, err_addr_limit, `make formal` (F3-regs-flush, F3-regs-sched) |
| Frame-parallel cases of the design review and the protocol models | Pass on two engines | top_ring_order, top_abort_drain, top_abort_order, top_same_output_pair, top_buffer_reuse, top_slot_reuse, top_async_tags, top_sync_pairs, top_held_writer_fence, top_hold_progress |
| Fences on reference and co-located reads, write IDs and progress | A memory monitor fails any read of a watched word whose write is acknowledged only later; in every top-level test a layout monitor fails a write whose ID is not that of its section (interface specification, section 2.4) and a write by an RE to a row that its published progress has passed, abort fill included; top_missing_fence requires each synchronous pair to read its damaged partner while it is written | top_far_mv, top_p_far_mv, top_b_colfence, top_missing_fence, top_trunc_mid_mb, err_abort_fenced, err_abort_ids |
| Errors and resets: truncated, corrupt and lost slices, slices cut at every byte of dense CABAC residual, skipped redundant slices, lost picture and end-of-picture records (scaling lists of a later picture kept its own), picture record writes lost over chosen older ring words, record read errors with per-picture scaling lists, RE aborts at a zero watchdog limit on one-MB-wide pictures, while the other engine is fenced on the aborted picture and after every MB record was taken with write responses held, RE aborts with a tile row written in part and with every pixel write response held, error records followed by lost slice or error record writes, error records past the expected MB and MB records outside a slice, MB records over the record length limit (ERRF_RING_LEN), AXI errors on every requester (DECERR and EXOKAY on reference reads included), damaged compressed copies, reset in mid-decode, first access after reset, random start state | Every picture returns a status, and every status entry of every top-level test keeps the rules of the interface specification, section 4.4 (decoded plus concealed MBs, error map rows against the concealed count); no byte of a picture buffer is written twice in a picture, abort fill included, and an aborted picture counts exactly the MBs of which its fill wrote any byte as concealed; intact pictures match ffmpeg | err_*, reset_*, err_abort_fill_row, err_abort_fill_held, edge_abort_fill_row, edge_abort_fill_held, err_rec_slice_lost, edge_rec_slice_lost, err_rec_cover, random_state, top_ref_decerr, edge_ref_decerr, top_redundant, edge_redundant, err_rec_cqm, edge_rec_cqm, err_wd_zero_small, edge_wd_zero_small, err_abort_fenced, edge_rec_wr_err_long, edge_abort_count |
| Seeded corruption campaign, I, P and IBBP streams | All 2,000 corruptions ran on the final RTL: every picture returned a status, no hang, no write outside the writing picture's own buffers, no bad compressed copy, and every picture from the next intact IDR matched ffmpeg; the RTL has changed since (known issue 11) | `make campaign`, err_campaign_sample in `make test` |
| Hostile context beside an intact one (design-review finding 4) | The hostile pictures hold both engines for their budget while the intact EDs wait on full rings, and the intact pictures match ffmpeg without a watchdog flag | err_hostile_hold |
| Register port and entropy decoder handshakes | Unmapped addresses answer SLVERR, read zero and change nothing, unnamed offsets read zero, a held write response keeps its code while the next write waits, and an ED whose done is held keeps its outputs and its watchdog still | regs, ed_done_wait |
| Bound checkers | Bound in every top-level test, the L2 port checker and the proofs' assumption checks included | `make test` |
| Formal proofs | Fence rule of the reference fetch on the shared L1, wait order and the 29-cycle dispatch bound, tags never reused in flight, the fence flags of both engines, progress over counted rows in the progress unit, write bounds of write-back (abort fill included), compressor burst addresses, status entries, record rings and ring registers, the Golomb-Rice step of the round trip, the engine's start on an idle fetch | `make formal` (in CI), `make formal-long` |
| Entropy units | Model encoders written from the standard, record for record | test-cabac, test-cavlc |
| Deblocking, DistScaleFactor table | Independent models | test-deblock, test-mvd_dsf |
| Protocol models (progress, fences, holds, invalidation, RWS; L2 pipeline; L1 fills in any order; the by-ID path through decompressor, L2 and L1) | No error at the sizes stated in the specification, section 8.8, and the test plan | `make model` |
| Netlist simulation of the edge build | At df546e2 the CABAC P pictures of edge_p_cabac decoded with the busy cycles, bins and status cycles of the RTL run, as did the I pictures of edge_i_cabac on an earlier netlist, and every control output was known after reset from an unknown start; the stream targets do not build with the current testbench (known issue 19) | `make gls-edge`, `make gls-reset` |

## Measured results

Each figure names the commit of the tree it was measured on and the make
target that measured it. The figures at fd63b2f come from the runs perf_ibbp_long, its one-engine and
edge-build variants and perf_bins_qp18 of `make perf`; the other runs of
`make perf` were not repeated on that RTL and keep their older commit.

| Figure | Measured | Target | Commit, make target |
|---|---|---|---|
| CABAC bins per cycle, whole entropy decoder, I pictures at QP 18 | 1.027 | 0.9 | fd63b2f, `make perf` (perf_bins_qp18) |
| RE cycles per MB, IBBP CABAC, 30 pictures, two REs, all waits, L2 and recompression on | 97.6 (154.6 at 62f23fb); 86.4 without record and fence waits | 96 | fd63b2f, `make perf` (perf_ibbp_long) |
| The same at 7,680 wide, 6 pictures of 3 MB rows | 117.1; 83.1 without record and fence waits (fence waits 24%) | 96 | aea3cab, `make perf` (perf_ibbp_wide) |
| The same on one RE | 86.0 (146.4 at 62f23fb) | 96 | fd63b2f, `make perf` (perf_ibbp_long@one) |
| Two REs against one, elapsed cycles of the 30 pictures | 1.74 (1.87 at 62f23fb) | 1.8 | fd63b2f, `make perf` |
| The same stream on the edge build (one RE, no L2) | 86.7 | 96 | fd63b2f, `make perf` (perf_ibbp_long@edge) |
| Lead of the tag check over intra prediction, mean in MBs, two REs | 8.47 and 7.81 (3.43 and 3.53 at 62f23fb) | L = 8 | fd63b2f, `make perf` |
| Mean miss-to-fill time of the reference fetch lanes, two REs | 225 and 252 cycles (450 to 462 at 62f23fb) | | aea3cab, `make perf` |
| Reference read bytes per pixel, L2 and recompression on against both bypassed, P and IBBP streams | 0.928 against 2.237 (0.41) | at most 0.75 | aea3cab, `make perf` (run_bandwidth.sh) |
| Cycles of lv_inter: bi-predicted 16x16 MB; B_8x8 of 8x8, 8x4, 4x8, 4x4; worst level-limited pair | 31.3; 37.3, 49.3, 57.3, 65.3; 110 | 48; 96; 192 | 9debe97, `make test-inter` |
| Cycles of lv_ref_fetch alone at 200-cycle latency: bi-predicted 16x16 MB; B_8x8 of 4x4 | 38.2; 139.7 | 48; 96 | 7d10eab, `make test-ref_fetch` |
| Corruptions run, pictures with a status, hangs, writes outside the writing picture's own buffers, bad compressed copies, assertion failures | 2,000 of 2,000, 13,262 of 13,262, 0, 0 (of 7,872,510 write beats), 0 (of 13,262), 2 (known issue 11) | 2,000, all, 0, 0, 0, 0 | 741aced, `make campaign` |
| Pictures matching ffmpeg from the next intact IDR on | 2,370 of 2,370 | 99% | 741aced, `make campaign` |
| RTL lines and branches covered, test-plan cover points hit | 99.3% of lines and 98.3% of branches; 23 of 25 points, the other two unreachable by the specification (known issue 10) | 90% each, 25 | 051595c, `make coverage` in `.ci/run` |
| Mutants (deliberate test bugs), 113 rows | 104 killed, 4 proved equivalent by eqy (rows 57, 60, 61 and 106), 2 waived (rows 9 and 20), 3 listed survivors (rows 90, 120 and 124), 0 failures | every row killed or proved equivalent, at most 2 waived | 051595c, `make mutants` in `.ci/run` (whole table, four jobs, 1,531 s) |
| Proofs | 35 of 35 tasks of the CI list proved, none listed; the undecided tasks are in `make formal-long` (known issue 9) | all proved | 051595c, `make formal` in `.ci/run` |

The IBBP streams are libx264 High Profile at 320x240 with CABAC, 8x8
transforms, a B pyramid and weighted prediction, at a 200-cycle read latency
and 80% ready (`doc/performance.rst`). Synthesis and layout figures are in
`doc/implementation.rst`, formal results in `doc/verification.rst`.

## Running

CI runs `make lint test elab coverage mutants formal` through `.ci/run`, which
installs what it uses. Coverage runs beside the other stages, and the proofs
beside the mutants. A clean clone of 051595c passed in 64 minutes on an 8-core
machine that was also running the corruption campaign and synthesis jobs
(load average 20 to 40): lint and elaboration 80 s, tests 1,857 s, mutants and
proofs side by side 1,531 s, coverage ended 3,834 s after the start (known
issue 18). The other targets run outside CI.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds; register header check |
| `make test` | Model unit tests, then every testbench in `dv/tb/` in parallel (`TESTS=...` to choose) |
| `make elab` | Synthesis reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | Applies each row of `dv/mutants/mutants.tsv` (deliberate test bugs) to a copy and runs its test |
| `make model` | Murphi protocol models |
| `make formal` | SymbiYosys proofs; a listed failure is printed as a known issue |
| `make coverage` | Line and branch coverage and cover points under Verilator; a listed miss is printed as a known issue |
| `make perf` | Performance streams and report, and the reference bandwidth comparison |
| `make campaign` | Seeded corruption campaign with its report |
| `make synth`, `make synth-units`, `make synth-edge` | Synthesis of the full build, unit by unit at full-build parameters, or of the edge build |
| `make formal-long` | Proofs that take longer than CI allows; a listed failure is printed as a known issue |
| `make equiv-NAME` | Equivalence of one unit's netlist with its RTL |
| `make gls-edge`, `make gls-reset` | The synthesized edge netlist on one stream test, and its control outputs after reset from an unknown start |
| `make pnr` | Layout of one unit (`PNR_TOP`, by default lv_cavlc at 120 MBs wide, `PNR_PARAMS`) through the stock OpenROAD-flow-scripts flow, one config and constraint file for every unit |

A test passes when the simulator exits 0 and reports `TEST PASSED checks=N`
with N above zero. A test that fails on a known design gap carries a
`KNOWN_ISSUE` file and is reported without failing the run. The tools behind
each step, and their versions, are listed in `tools/README.rst`.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL; `lv_vdec_full.f` and `lv_vdec_edge.f` are the build lists |
| `rtl/include/lv_defs.vh` | Shared widths, fields, offsets and codes |
| `sw/include/lv_vdec_regs.h` | Register header, generated from `lv_defs.vh` by `sw/gen_regs.py` |
| `dv/` | Testbenches, bound checkers, reference and host models, stream cases, formal, protocol models, mutants, performance |
| `doc/` | Specification, unit interfaces, design review, test plan, implementation and performance |
| `syn/` | Constraints, RAM macro mapping and layout settings |
| `tools/` | Tool-specific make include and scripts |

## Known issues

Each line gives the issue and its measured figure or reason.

1. Engine rate, two REs: 97.6 cycles per MB on the 30-picture IBBP stream with the L2 and recompression on, against 96 (`make perf`, perf_ibbp_long, at fd63b2f; 154.6 before the reference path answered by ID). Without the cycles spent waiting on records and fences it is 86.4, so the miss lies in those waits of the pair. One RE meets the budget at 86.0, and two REs finish the 30 pictures 1.74 times as fast as one, against 1.8. At 7,680 wide (perf_ibbp_wide, 6 pictures, at aea3cab and not run again) two REs take 117.1 cycles per MB, 83.1 without the waits, of which fence waits are 24%.
2. Narrow partitions: the reference fetch alone takes 139.7 cycles per bi-predicted B_8x8 MB of 4x4 sub-partitions against 96 (`make test-ref_fetch` at 7d10eab), because such an MB needs about 100 tile reads per lane and each lane checks and reads one tile a cycle. Keeping the fetched tiles of small windows for the windows after them took it to 78.7 cycles and passed every fetch and stream test, but missed the clock by 48.7 ps (284e692), so it was taken back (Lobby-VDEC Unit Interfaces, section 3.9.1).
3. Residual: a fully coded MB takes 52.2 and 51.3 cycles in the record reader and 49.2 and 49.1 in lv_iqit on top_qp18 (RE 0 and RE 1, `make test-top_qp18` at db2801b), against 48 each. Such an MB is 49 beats of the coefficient stream (51 as Intra 16x16) and both units move one beat a cycle, so 48 needs a stream of 48 beats, for example with each chroma DC level carried in its AC block; this is not built (`doc/performance.rst`, section 3.8).
4. Entropy supply: four EDs on CABAC I pictures at QP 26 delivered an MB every 53.2 cycles against 48, limited by one regular bin a cycle (`make perf`, measured before the by-ID work and not again). The CABAC MB parser spends one bin-less cycle on each non-skipped inter MB, which perf_bins_qp18 (I MBs only) does not show.
5. Clock, units (`make synth-unit-NAME` at 2,350 ps, at c3ba6d6 unless named): lv_engine misses by -277.4 ps at 36f1bcb (-251.7 at 4f8de29), its worst path in inter prediction (u_inter.s0_select8_high_reg to the chroma sum register), whose RTL did not change; none of its listed endpoints lies in the abort count or the record cover logic changed since. lv_rec_rd misses by -39.6 at 36f1bcb (-81.2 at 4f8de29), from next_block_reg to the picture record walk (unchanged RTL), and lv_writeback meets it by +55.3 at c72f602, its worst path in the compressor (unchanged RTL), the new fill paths at +96.7 or more. lv_ed misses by -123.4 (the CABAC regular bin path, -110.2 at aea3cab), lv_ref_fetch by -103.3, lv_l2 by -80.5 and lv_iqit by -11.9, and the other units meet it, lv_cabac by +9.5. Synthesis trades any time left against its own estimate after layout for area, so shortening one path moves the netlist slack of paths that did not change (`doc/implementation.rst`, section 4).
6. Clock, whole builds: the edge build misses by -404.7 ps of netlist slack at c3ba6d6 (`make synth-edge`, 797,979 cells, TNS -336,629 ps, estimate after layout +2 ps), from -200.0 at aea3cab, its worst paths now in the CABAC residual parser from resid_read0_reg, which the overrun mend changed; this was not traced further. The full build was not synthesized on this RTL (it was ended by the out-of-memory killer three times before); it was last synthesized at a810d88, at -360.4 ps.
7. Layout (`make pnr`): lv_cavlc ends with 2 and 6 router violations at register-file pins, lv_intra with 4, lv_deblock with 52 (3 shorts) after two attempts, none of them with a slack after detailed routing. lv_ed, lv_engine whole, lv_ref_fetch, lv_rec_rd, lv_iqit, lv_cabac, lv_mvd, lv_sched, lv_regs, lv_axi_fabric and the whole builds were not laid out. Those layouts used the former minimum output delay of +50 ps, under which output hold could not fail, so their hold figures do not cover the outputs.
8. Equivalence (`make equiv-NAME`): see `doc/implementation.rst`, section 7. lv_intra gave no answer in 1,800 s twice, and the units whose RTL changed since their proof were not run again.
9. Formal (`make formal`, `make formal-long`): F1-progress end to end (1,800 s, abc pdr to frame 19), the tile round trip F4-roundtrip (900 s after its harness took the coder's k stage), F3-comp and F3-comp-length stay undecided in `make formal-long`, and the progress rule is composed from proved steps and one argued step. F4-enc, F4-place, F4-row and F4-row-bmc have results only from before the coder's k stage, and their harness must be brought up to it. Of the four proof assumptions, the fetch being idle at picture start is proved only for its read IDs (Lobby-VDEC Test Plan, section 7.4). The rule that each picture buffer byte is written at most once (F8, `make formal-long`) is bounded only: the tasks free in every input found no counterexample to depth 23 (compressed copy on) and 24 (off, and the edge build), which ends before the first fill write beside a written tile, and all covers of F8-once-reach stay unreached; only the narrowed F8-once-small (one MB, one luma tile row, depth 32) reaches that case, where it found the fault of the earlier fill and finds none now. Its simulation twin a_f8_once runs in every top-level test.
10. Coverage (`make coverage` in `.ci/run` at ed19479, the current RTL, writeback_bounds left out as known issue 23): 99.4% of lines and 98.6% of branches, and 23 of 25 test-plan cover points (99.4%, 98.5% and 23 at 52dbbff). The two not hit cannot arise by the specification: an RWS lift on a fence (interface specification, section 8.6) and ERRF_WR_BOUNDS in a status entry (sections 5.1 and 9.1). Of the checkers' cover properties 45 of 49 were hit at 52dbbff; the four missing ones are hit since by regs (c_slverr, c_b_backpressure), ed_done_wait (c_done_wait) and writeback_bounds (c_bounds_flag, but see known issue 23), each shown in a single-test coverage run, and the whole coverage run was not repeated on the current RTL. The listed misses are in `dv/coverage/known_misses`.
11. Corruption campaign (`make campaign` on the RTL of 741aced, run in two parts into one folder): all 2,000 corruptions ran with every figure at its target. The checker assertion that failed in 2 of the 125 runs (seeds 400 to 415 and 480 to 495) was a wrong property; with it mended those two runs passed (0 assertion failures, 204 of 204 statuses, 40 of 40 pictures after the next intact IDR matching ffmpeg). The RTL has changed since (abort fill, record reader, scaling lists, descriptor copy, redundant slices, residual parser), and the campaign was not run again on it. The write and compressed-copy monitors have not been shown to fail on a planted fault.
12. The L2 keeps six miss entries per bank, neither pooled nor sized from a 7,680-wide run. The 7,680-wide run (perf_ibbp_wide, `make perf` at aea3cab) spends 1.3 and 1.2 cycles per MB at the lanes' miss limit and 3.8 and 3.0 at the read port, but the occupancy of the L2 miss entries is not measured. No test measures how often a read to a set whose ways are all held is handed back to the fabric.
13. Deblocking under heavy tile back-pressure runs at 128.6 cycles per MB against 124.8 before its block store moved into RAM arrays (`make test-deblock` at 056ad90), because one output job runs at a time.
14. Mutant rows (`make mutants`, deliberate test bugs): three rows survive every test tried and are listed. Rows 90 (lv_cabac, a reset value seen only before the first operation) and 124 (lv_rec_emit, an early end-of-picture pulse, the fault of the retired row 5) are believed equivalent but unproved, because eqy cuts the design at its registers and both arguments need an invariant across them. Row 120 (lv_iqit) adds a wait cycle at some MB starts and changes no data, and no test bounds the unit's cycles per MB. Rows 9 and 20 are the two waivers. In `.ci/run` at 52dbbff (the current RTL) the whole table of 113 rows took 1,084 s at four jobs, beside the proofs: 104 killed, 4 proved equivalent, 2 waived and 3 listed survivors.
15. A picture whose record writes all fail ends RESULT_TIMEOUT only after the whole RE budget (err_axi_each), because the exhaustion rule of the interface specification, section 9.4, covers read errors only.
16. Files past the 600-line split guideline (lines of logic): lv_l2_bank (1,092), lv_rc_decomp (722), lv_cavlc (673) and lv_ref_fetch (640). lv_engine and lv_vdec_core are past it with instance wiring.
17. Tests that show less than their names suggest: at the top level a fence cannot arise inside an RWS-eligible pair, so throttling with a fenced partner is shown only in the l2 testbench; co-located pictures in the B tests keep one list setup across their slices; a CbCr fence fault that lets a read through one row early is caught only by the F1-lane proof; err_abort_parked never saw a miss entry shared by both ports.
18. CI time: the requirement aims at 30 minutes, and CI is not near it. A clean clone of ed19479 ran `.ci/run` on this 8-core machine with nothing else running: lint and elaboration 82 s, `make test` 2,217 s (152 tests, each simulator run on one thread), the 30 coverage models all built after about 53 minutes, the mutants (113 rows: 104 killed, 4 proved equivalent, 2 waived, 3 listed, 0 failures) and the 35 proofs (all passed) ended after 2,127 s on their own stage, and `make coverage` ended 4,773 s (80 minutes) after the start with 151 of 152 runs passed, 99.4% of lines, 98.6% of branches and 23 of 25 cover points. The one failure, writeback_bounds under Verilator, is now listed (known issue 23), and CI was not run again after that listing. The CI run of the previous landing took 5,836 s against 3,786 s for the same tree here, so a CI run of this tree may come near or past its 120-minute limit. The work grew with the tests and monitors added since (write-once and fill monitors in every top-level test, ten new tests, a whole-design coverage model for regs); four monitor-only testbenches now share coverage models.
19. `make gls-edge` does not build with the current top-level testbench: its file list lacks the monitors added since the last netlist run (tb_layout_pkg, tb_fence_mon, tb_wr_hold, tb_write_once, tb_fill_mon), and the layout monitor reads engine progress through the RTL hierarchy, which a netlist need not keep. The netlist stream tests were not run on the current RTL.
20. Output hold before layout (the PORT_HOLD line of every synthesis target, fast corner, ideal clocks, at c3ba6d6): every unit has outputs that miss the 50 ps hold requirement that the inputs of the next block assume, worst -18.8 ps (lv_writeback at c72f602; -18.2 ps in lv_inter at c3ba6d6), because a register can drive a port through one inverter; layout must add the delay, and no layout has been run with the new minimum output delay.
21. Record reader weaknesses found by review and not covered by a test: a damaged header whose length fits its type is walked by that length. Cases on which the interface specification is silent and no test decides: whether an error record after the skipped records of a slice whose slice record failed covers, whether a skipped MB record moves the next expected MB, whether an all-zero word inside a picture fails the record checks, and whether an end-of-picture word that fails its own checks ends a cover at W*H. The covers of error records are exact while the error records between two concealment runs rise in address, which the entropy decoder's record order gives.
22. Abort fill paths checked only by assertions and reasoning: no test aborts while a tile or a motion record is half taken, so the fill's completion of such a unit from its next beat is not run. After the change to the fill, err_abort_count, err_abort_count_wide and edge_abort_count end with every MB written before the fill (nothing left to fill), so the fill itself is shown by err_abort_fill_row, err_abort_fill_held, their edge versions and the mid-picture aborts of err_watchdog, err_abort_fenced, top_abort_drain and top_abort_order. The testbench infers the fill's start from the writes (the first RE write issued with none outstanding after the budget), which holds only while the write-back is idle before the fill. Samples written before the fill are not compared with ffmpeg, because they may lack filtering at edges shared with filled MBs.
23. writeback_bounds, with the write-back checkers bound since this release, fails the checker's write-once assertion under Verilator only (`make coverage` at ed19479): the copy port is seen to write the 32 bytes of the word at 0x103100 a second time in one picture. Under the simulator the same test passes with the same checker. The cause was not traced; the test is listed in `dv/coverage/known_misses`, so its data stays out of the coverage figures and c_bounds_flag is not hit in `make coverage`.
