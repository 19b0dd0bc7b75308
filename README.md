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
| B pictures: every B MB type, spatial and temporal direct, B pyramids, long-term references, 8x8 transforms and scaling lists in B | Frame-exact against ffmpeg on two engines, CABAC and CAVLC, full and edge builds | top_bframes, top_b_* |
| Weighted prediction: explicit in P and B slices, implicit in B slices | Frame-exact against ffmpeg; explicit B weights come from the project's own slice writer | top_p_weightp, top_b_weightb, top_b_explicit, top_b_explicit_ref, top_b_long_term |
| Reference fetch and inter prediction, one lane per list | Sample for sample against an independent model at every fraction and block size | test-inter, test-ref_fetch, test-mc |
| Shared L2, recompression and decompression, on by default in the full build | Every full-build stream test runs with both on and matches ffmpeg; the units match the format and L2 models; the compressed-copy decision made at admission holds while CTRL_RC_EN changes | test-l2, test-l2_uncached, test-rc, test-rc_decomp, top_rc, top_rc_toggle, err_garbage_ref, top_reset_l2 |
| Reference-window synchronization | Eligible pairs throttled, dependent and asynchronous pairs never blocked, thresholds 0 and maximum | top_rws_dependent, top_rws_thresh, test-l2 |
| Full build (4 entropy decoders, 2 engines, 32 contexts) and edge build (1, 1, 16, 128-bit, no L2) | Both lint and decode | `make lint`, top_multi_ctx, edge_*, top_b_edge |
| Scheduler: rejection, status ring, flush, sync and async dispatch, fences, buffer reuse hold, watchdog and abort fill | Status entries match the scheduling reference model | err_*, top_sync_modes, top_multi_ctx |
| Frame-parallel cases of the design review and the protocol models | Pass on two engines | top_ring_order, top_abort_drain, top_same_output_pair, top_buffer_reuse, top_slot_reuse, top_async_tags, top_sync_pairs, top_held_writer_fence, top_hold_progress |
| Fences on reference and co-located reads | A memory monitor fails any read of a watched word whose write is acknowledged only later | top_far_mv, top_p_far_mv, top_b_colfence, top_missing_fence, top_trunc_mid_mb |
| Errors and resets: truncated, corrupt and lost slices, lost end-of-picture records, AXI errors, damaged compressed copies, reset in mid-decode, first access after reset, random start state | Every picture returns a status; intact pictures match ffmpeg | err_*, reset_*, random_state |
| Seeded corruption campaign, I, P and IBBP streams | All 2,000 corruptions run: every picture returned a status, no hang, no write outside the pictures in flight, every picture from the next intact IDR matched ffmpeg | `make campaign`, err_campaign_sample in `make test` |
| Hostile context beside an intact one (design-review finding 4) | The hostile pictures hold both engines for their budget while the intact EDs wait on full rings, and the intact pictures match ffmpeg without a watchdog flag | err_hostile_hold |
| Bound checkers | Bound in every top-level test; the L2 port checker in the l2 tests and the campaign | `make test` |
| Formal proofs | Fence rule of the reference fetch, wait order, write bounds of write-back (abort fill included), status entries and record rings, by induction | `make formal` (in CI) |
| Entropy units | Model encoders written from the standard, record for record | test-cabac, test-cavlc |
| Deblocking, DistScaleFactor table | Independent models | test-deblock, test-mvd_dsf |
| Protocol models (progress, fences, holds, invalidation, RWS; L2 pipeline) | No error at the sizes stated in the specification, section 8.8 | `make model` |

## Measured results

| Figure | Measured | Target | Make target |
|---|---|---|---|
| CABAC bins per cycle, whole entropy decoder, I pictures at QP 18 | 1.022 | 0.9 | `make perf` |
| RE cycles per MB, IBBP CABAC, two REs, all waits, L2 and recompression on | 208.9 | 96 | `make perf` |
| The same before the L2 read only the sectors a read needs (see known issue 1) | 174.2 | 96 | `make perf` |
| The same with L2 and recompression bypassed, before that change | 206.2 | 96 | `make perf` |
| The same on one RE with L2 and recompression on, before that change | 159.8 | 96 | `make perf` |
| Two REs against one, IBBP, before that change | 1.65 | 1.8 | `make perf` |
| Reference read bytes, L2 and recompression on against both bypassed, 80x48 IPPPP | 0.661 | at most 0.75 | `make test-top_ref_bandwidth` |
| Corruptions run, pictures with a status, hangs, writes outside the pictures in flight | 2,000 of 2,000, 13,262 of 13,262, 0, 0 | 2,000, all, 0, 0 | `make campaign` |
| Pictures matching ffmpeg from the next intact IDR on | 2,370 of 2,370 | 99% | `make campaign` |
| RTL lines and branches covered | 99.0% and 97.5% | 90% each | `make coverage` |
| Test-plan cover points hit | 9 of 25 | 25 | `make coverage` |
| Mutants (deliberate test bugs), 56 rows | 50 killed, 3 proved equivalent, 2 waived, 1 known issue | every row killed or proved equivalent, at most 2 waived | `make mutants` |
| Proofs | 16 passed, 3 listed failures undecided | all proved | `make formal` |

The IBBP stream is libx264 High Profile at 320x240 with CABAC, 8x8 transforms,
a B pyramid and weighted prediction, at a 200-cycle read latency and 80% ready
(`doc/performance.rst` gives the commits). The rows marked "before that
change" were measured on the RTL of commit 18645aa with the present reference
fetch, and were not measured again after the L2 sector fills. The
campaign ran on one model of the RTL at commit 18645aa and was not run again
after the later RTL changes, except for the 20 corruptions of
err_campaign_sample in `make test`.
Synthesis and layout figures are in `doc/implementation.rst`, performance
details in `doc/performance.rst`, formal results in `doc/verification.rst`.
The coverage, mutant and proof figures come from the last CI run on a clean
clone.

## Running

CI runs `make lint test elab coverage mutants formal` through `.ci/run`, which
installs what it uses; coverage runs beside the other stages (27 minutes on a
clean clone of an 8-core machine under light other load). The other targets run
outside CI.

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
| `make pnr` | Layout of lv_cavlc at 120 MBs wide through the stock OpenROAD-flow-scripts flow |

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

Each line gives the issue and its reason or measured figure.

1. Engine rate: 208.9 cycles per MB on the IBBP stream with two REs and the L2 and recompression on, against 96 (`make perf`). Before the L2 read only the sectors a read needs, the same stream ran at 174.2 (206.2 bypassed, 159.8 on one RE). The sector fills halved the reference bytes but raised the L2 fills from 5,121 to 14,516, because the next tiles of a compressed segment miss again, and a miss now takes 578 to 628 cycles to its fill, more than 64 misses outstanding can cover. Reading each compressed segment's used sectors at once, from the sizes in its header row, is the fix not yet made. A bi-predicted 16x16 MB takes 49.2 cycles in the reference fetch against 48 (`make test-ref_fetch`), and lv_inter takes more than 96 cycles for B_8x8 MBs of 8x4, 4x8 and 4x4 sub-partitions, because each sub-partition is filtered as its own window a row a cycle (`make test-inter`).
2. Two REs reach 1.65 times one RE on the IBBP stream against 1.8 (`make perf`, before the L2 sector fills; not measured since).
3. A fully coded MB reaches lv_iqit as 50 coefficient beats against its 48-cycle budget, because each chroma DC block takes a beat of its own in the record reader's coefficient stream, and lv_iqit adds a cycle after the chroma DC beats and one at each MB handover (about 52 in all).
4. Entropy supply: four EDs on CABAC I pictures at QP 26 deliver an MB every 53.2 cycles against the 48 that two engines at 96 need, limited by one regular bin a cycle (207.5 bins an MB need 51.9 cycles on four EDs) (`make perf`). On the IBBP stream they deliver one every 20.7 cycles.
5. Clock, units: at the slow corner at 2,350 ps, lv_ed (-275.4 ps), lv_cabac (-67.6), lv_cavlc (-3.6) and lv_rec_rd (-248.5, unchanged, because its timing rework broke top_abort_drain and was taken back) miss (`make synth-unit-NAME`). lv_sched (+3.8), lv_regs (+67.5), lv_mvd (+71.1), lv_l2 (+65.9), lv_rc_decomp (+67.7), lv_writeback (+22.3), lv_ref_fetch (+56.6), lv_deblock (+228.8), lv_intra (+11.4) and lv_iqit (+44.0) meet it, and lv_inter and lv_axi_fabric met it before and are unchanged. lv_engine was not run. Results of the same logic vary by 20 to 250 ps from run to run in the entropy units (`doc/implementation.rst`).
6. Clock, whole builds: the edge build misses by -335.4 ps of netlist slack, while the synthesis estimate after layout meets the clock by 11 ps (727,162 cells, `make synth-edge` at a810d88), with failing paths inside lv_ref_fetch, lv_cavlc, lv_slice_hdr, lv_writeback, lv_cabac, lv_rec_rd and lv_intra, several of which meet the clock in their own unit runs. The full build misses by -360.4 ps of netlist slack, with the estimate after layout meeting the clock by 37 ps (1,940,845 cells, `make synth` at a810d88), with failing paths in lv_cabac, lv_bsr, lv_mvd, lv_cavlc and lv_slice_hdr. The -864.6 ps through the CABAC context loop of the earlier full-build run is gone.
7. Layout: `make pnr` (lv_cavlc at 120 MBs wide) was not run again and still ends with router DRC violations at the register-file macro pins, so no slack after detailed routing exists.
8. Formal (`make formal`): three proofs are listed failures, each undecided within its limit: F1-progress (write-back publishes progress only over acknowledged rows; its SVA twin passes in the top-level tests), F2-dispatch (the 44-cycle dispatch bound; its twin passes in the top-level tests) and F4 (tile round trip; its twin passes on 400 random tiles in rc_decomp). The compressor's own compressed-copy writes have no bound proof. The proofs assume that an engine starts a picture with the fetch idle, that the partner's progress does not fall while a fence is active, that admission never reuses a tag in flight and that ring registers stay fixed while in use; these are checked in simulation only.
9. Coverage (`make coverage`): 9 of the 25 test-plan cover points are hit. Six are not written because their events show on no port, five are written in part and five are not hit, all listed in `dv/coverage/known_misses`. The tests rc, rc_row_limit and rc_decomp end in their cycle watchdog under Verilator and l2 fails an assertion there, while all pass under the simulator (cause not found, and a register that relies on its start value would explain the first three). top_one_re_l2 and top_one_re_bypass do not build under Verilator (a defparam on NUM_RE). These stay out of the coverage figures.
10. Corruption campaign: it ran on the RTL of commit 18645aa, and the timing, L2, decompressor, reference fetch and record reader changes since were not put through it again (only err_campaign_sample). The write monitor checks each write against every picture in flight, not the writing picture, because the memory port's IDs name the engine. Pictures are compared, not the compressed copy. The campaign model is built with Verilator, because the simulator's compiled mode stepped down to its slower form on this testbench.
11. The default watchdog limit (8,192 cycles per MB, interface specification, section 9.3) is derived from the standard's bin and bit limits per MB and passes I pictures at QP 1 to 10 (`make test-top_wd_low_qp`), but the rule does not bound very short slices with large headers.
12. Record reader after an abort: a record stored before the abort went on to push its job after the engine's flush, so the next picture on that engine counted one motion record too many and could publish progress ahead of its acknowledged rows. This was found by reading after a timing rework exposed it, and is fixed; no test on the present RTL reaches that order, and the abort tests pass.
13. lv_rc_decomp decides whether to read a reference's compressed copy from the live CTRL_RC_EN rather than the buffer's compressed bit, which is safe only because the raw copy is always written.
14. Files past the 600-line split guideline: lv_cabac_mb_next (1,121 lines of logic), lv_cabac_mb (708), lv_cavlc (863), lv_cabac_resid (802), lv_ed (645), lv_slice_hdr (647), lv_sched (871, whose proof reads it alone), lv_sched_admit (672) and lv_rec_rd (724). lv_engine and lv_vdec_core are past it with instance wiring. lv_cabac_mb_next repeats runs of the residual parser's code.
15. Tests that show less than their names suggest: at the top level a fence cannot arise inside an RWS-eligible pair, so throttling with a fenced partner is shown only in the l2 testbench; top_rws_thresh checks the pictures after its DPB change as written, not against ffmpeg; co-located pictures in the B tests keep one list setup across their slices, because ffmpeg takes temporal direct lists from the co-located picture's last slice; top_rc_toggle compares pictures, not which buffers got a compressed copy; top_missing_fence shows that a fence wait took place, not which pair waited; lv_l2_chk is bound in the l2, l2_uncached and rc_comp_idle tests and the campaign, not in every top-level test.
16. When every way of an L2 set half is held, a read is passed to the fabric only at the head of its queue, which costs latency. No test measures how often this happens.
17. Deblocking under heavy tile back-pressure runs at 132.1 cycles per MB against 124.8 before its block store moved into RAM arrays (`make test-deblock`), because each output job reads its slot before sending. That no block array gets two reads or two writes in a cycle rests on the slot role order and is checked by assertions in simulation only.
18. Mutant row 9 (lv_cabac_mb_next) survives its test and is believed equivalent, but no proof has been run (`make mutants`, listed).
