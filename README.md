# Eauze-CABAC

Eauze-CABAC is an H.264/AVC High-profile entropy codec subsystem for a cloud
transcoding chip. An encode path turns macroblock syntax records into slice
NAL units and a decode path turns slice NAL units back into records. Both run
at the same time from one 480 MHz clock, each taking one slice per job from a
scheduler that serves 16 descriptor queues. The RTL is Verilog-2005 for the
ASAP7 reference flow.

```
              s_axil (AXI4-Lite)                       irq
                     |                                  ^
            +--------v----------------------------------+-----+
            | ez_sched: registers, 16 queues, head cache,      |
            | QoS arbiters with lookahead, completions         |
            +---+-------------------+--------------------+-----+
                | encode jobs       | s_axis head        | decode jobs
   s_axis  +----v------+      +-----+------+      +------v-------+
   ------->| ez_axis_in|----->| ez_enc_rec |      | ez_dec_front |
           +-----------+      +--+------+--+      +------+-------+
                                 |      |                |
                        +--------v-+  +-v-----------+  +-v--------------------+
       ez_nbr_store <-->|ez_enc_bin|  |ez_cavlc_enc |  | ez_dec_cabac: two-bin|
                        +----+-----+  +-----+-------+  | BAD and parser, or   |<--> ez_nbr_store
                             |              |          | ez_cavlc_dec         |
         ez_ctx_mem <--> +---v------+       |          +----------+-----------+
       (encode, decode,  |ez_enc_bae|       |                     |
        snapshot banks)  +---+------+       |          +----------v-----------+
               |             |              |          | ez_dec_rec           |---> m_axis
         +-----v-----+   +---v--------------v---+      +----------+-----------+
 rate <--|ez_rate_est|   | ez_packer            |                 |
 query   +-----------+   +---------+------------+                 |
                                   |                              |
            +----------------------v------------------------------v---+
            | ez_dma: AXI4 master, 128-bit, 40-bit address             |---> m_axi
            +----------------------------------------------------------+
```

## Features

What is built and runs at the top level is listed here. The known issues
list what is not yet built or does not yet meet its target.

- AXI4-Lite register file with 16 queues, descriptor and completion rings,
  a head cache in one SRAM macro, strict live-over-batch priority with
  round robin among live queues and weighted round robin among batch
  queues, and a one-job lookahead per engine whose input is read at its
  pick and which a live job can replace.
- AXI4 DMA master with one ID per client and 4 KB client buffers in SRAM
  macros.
- CABAC encode of I, P and B slices, with the 8x8 transform and I_PCM:
  record reader and checks, binarizer with neighbor-based context selection
  and a 512-column line buffer, context memory of 1,024 contexts with a
  32-lane init engine, arithmetic encoder taking two regular bins and a
  bypass group per cycle, NAL packer with emulation prevention.
- CABAC decode of I, P and B slices: front end with start-code search and
  emulation prevention removal, two-bin arithmetic decoder with syntax
  parser for every MB and sub-MB type, record emitter with a 512-beat MB
  ring to m_axis or memory, error detection with resume at the next slice.
- CAVLC encode and decode of I, P and B slices, sharing the neighbor store,
  packer, front end and record emitter of each path.
- Every path codes 4:0:0, 4:2:0, 4:2:2 and 4:4:4 at bit depths from 8 to 14
  (High 10, High 4:2:2 and High 4:4:4 Predictive syntax): 4:2:2 chroma DC
  blocks of 8 coefficients and 8 chroma AC blocks per component, 4:4:4 Cb
  and Cr coded as luma with their own contexts and the 8x8
  coded_block_flag, levels, mb_qp_delta and PCM samples over each depth's
  range, and records with 32-bit levels and 16-bit PCM samples above 8
  bits. 8-bit 4:2:0 and 4:0:0 records are as in release 1.1.
- Interlaced coding on both paths, in CABAC and CAVLC: field pictures and
  MBAFF frames, with mb_field_decoding_flag and its inference, the field
  significance contexts, the ref_idx ranges of field MBs, and the MBAFF
  neighbor locations worked out once in each path's neighbor store, whose
  line buffer keeps both bottom edges of every pair above for pictures up to
  512 MBs wide. Interlaced descriptors and records get their own checks.
- Rate estimator: 16-lane query port of 10-bit context indices over the
  snapshot of the encode context states, answered in three cycles, and a 46-bit slice estimate
  priced from the states the arithmetic encoder reads, which never wraps.
- A transaction-level reference model in C (CABAC and CAVLC, I, P and B,
  progressive, field and MBAFF, every chroma format at depths 8 to 14),
  a class-based constrained-random testbench with a scoreboard, unit
  testbenches for the hardest units, bound assertion checkers, formal proofs
  of the common modules, the scheduler's arbiter and engines, the whole
  scheduler near reset and the stream port filter, and a table of planted
  faults.

## Documents

- `doc/interface.rst`: ports, registers, descriptors, completions and the
  record format.
- `doc/architecture.rst`: units and the interfaces between them.
- `doc/design_review.rst`: the review of the plan and what covers each case.
- `doc/test_plan.rst`: the checks, cover points and planted faults.
- `doc/known_issues.rst`: missed targets, failing tests and features not
  yet built.
- `sw/ez_cabac_regs.h`: the register map for software.
- `tools/README.rst`: which tool runs each step.

## Build and test

```
make -k -j -O lint elab test formal coverage mutants
```

`make lint` runs Verilator with `-Wall` and slang on the shipped build,
`make elab` checks the whole design for latches, loops and undriven or
multiply driven nets in synthesis, and `make test` runs every unit and
top-level test on fixed seeds with assertions on, then decodes every
RTL-encoded slice in ffmpeg. `make formal` runs the SymbiYosys proofs,
`make coverage` reruns under Verilator the tests of `dv/coverage_tests.txt`,
which together reach every line, branch and cover point that both test
lists reach (`COVERAGE_FULL=1` reruns them all), and `make mutants` runs the
planted-fault table.

With `-j` the checks run side by side. Their lint runs, tests, proofs and
planted faults share one pool of job slots, one per core unless `JOBS` is
set, so together they start no more jobs than one check alone. Each output
line starts with its target's name, `-O` keeps a check's output together,
and `-k` lets every check finish when one fails. Each proof is limited by
the processor time of its solvers, so a busy machine slows it but does not
fail it. CI runs `.ci/run`, which installs ffmpeg, calls the command above
and ends with one line adding up the passed and failed counts of every
check.

Four targets run outside CI. `make synth` synthesizes the full design for
the clock less its 10% margin and reports the worst paths and area of each
unit against the clock. `make pnr` synthesizes each of the top's 14 units on
its own, lays it out at the slow and fast corners and checks its routed
netlist against its RTL. The whole design (about 454,000 cells) is past what
the router closes in one piece, so no layout of the whole is made.
`make pnr PNR_UNIT=ez_dma` takes one unit. `make equiv`
synthesizes each unit of the top on its own and proves it equal to its RTL,
then proves the top's own logic with the units as black boxes.
`make gate-test` and `make gate-reset` run top-level tests and a reset check
on the synthesized netlist. `tools/README.rst` names the tool of each step.

## Measured results

This is release 1.2, which adds High 4:2:2 and 4:4:4 syntax on all four
paths to the interlaced coding of release 1.1. All 14 units were laid out by
`make pnr` at both corners with the RTL and constraints of this release, and
every routed netlist is proved equal to its RTL. All 14 units pass every
layout check. The top's glue is
proved equal to its synthesis by the glue step of `make equiv`
(`tools/equiv_units.sh` with the unit `glue`), and both gate-level targets
pass from X, all on the RTL of this release. The missed figures, the checks
that are only bounded and the checks not yet run are listed in the known
issues. The
figures below come from the runs named in the last column, on the seeds of
the test lists, and targets are those of the requirements.
Throughput is counted at the ports and the slice gap by a testbench probe at
the coders' bin interfaces, as the interface specification's section
Performance defines them, with bins from the model.

| Figure | Target | Measured | Run |
| --- | --- | --- | --- |
| Encode bins per cycle per slice, coefficient-heavy I slices at QP 22 and below, 10% W stall | at least 2.0 | 2.74 lowest on random slices, 2.22 on the libx264 I streams | `make test` (`perf_enc`) |
| Encode bins per cycle per slice, coefficient-heavy P slices | at least 2.0 | 2.74 lowest on random slices, 2.12 on the libx264 P stream | `make test` (`perf_enc_p`) |
| Decode bins per cycle per slice, same I streams, 10% m_axis stall | at least 1.4 | 1.59 lowest on random slices, 1.70 on the libx264 I streams | `make test` (`perf_dec`) |
| Decode bins per cycle per slice, same P streams | at least 1.4 | 1.61 lowest on random slices, 1.63 on the libx264 P stream | `make test` (`perf_dec_p`) |
| Encode bins per cycle per slice, coefficient-heavy MBAFF and field I and P slices at QP 22 and below, 10% W stall | at least 2.0 | 2.73 lowest on random slices | `make test` (`il_perf_enc`) |
| Decode bins per cycle per slice, same MBAFF and field slices, 10% m_axis stall | at least 1.4 | 1.59 lowest on random slices | `make test` (`il_perf_dec`) |
| Encode bins per cycle per slice, coefficient-heavy 4:2:2 and 4:4:4 I and P slices at QP 22 and below, 8 and 10 bits, 10% W stall | at least 2.0 | 2.746 lowest (4:2:2 8-bit), 2.752 for 10-bit 4:2:2 and 4:4:4 | `make test` (`hi_perf_enc`) |
| Decode bins per cycle per slice, same 4:2:2 and 4:4:4 slices, 10% m_axis stall | at least 1.4 | 1.590 lowest (4:2:2 10-bit), 1.618 to 1.625 for the other three | `make test` (`hi_perf_dec`) |
| Bins per cycle of a 10-bit 4:2:2 MBAFF frame 8,192 pixels wide, QP 34 to 42, reported without a target | | encode 2.50 (I) and 2.54 (P), decode 1.37 (I) and 1.46 (P) | `make test` (`hi_wide`) |
| Slice gap, encode, slices of different queues, reads of 40 to 60 and of 128 cycles | at most 100 cycles | 89 largest, from a CABAC progressive to a CAVLC MBAFF slice, 84 stream-fed, 83 batch beside an empty live queue, 42 CABAC DRAM-fed, 27 CAVLC | `make test` (`gap`, `perf_enc`, `il_cavlc_perf`) |
| Slice gap, decode | at most 100 cycles | 42 largest on CABAC, 39 on CAVLC | `make test` (`gap`, `perf_dec`) |
| Slice gap, progressive, MBAFF and field slices of different queues interleaved | at most 100 cycles | 43 largest on encode and 42 on decode in CABAC, 38 and 40 in CAVLC | `make test` (`il_interleave`) |
| Slice gap, slices of 4:0:0, 4:2:0, 4:2:2 and 4:4:4 at 8, 10 and 14 bits from different queues interleaved on both paths | at most 100 cycles | 42 largest on encode, 45 on decode, and 42 and 46 on the 4:2:2 and 4:4:4 throughput slices. With half the slices in CAVLC, 69 on encode and 45 on decode | `make test` (`hi_interleave`, `hi_interleave_cavlc`, `hi_perf_enc`, `hi_perf_dec`) |
| Slice gap after a slice ending in a full I_16x16 MB and a skipped MB, with the decoder's stall on the record ring in the next slice's first MB added, 10% m_axis stall | at most 100 cycles | 45 largest, with no stall, in 4:2:0, 4:2:2 and 4:4:4 | `make test` (`dec_ring_gap`) |
| First input beat to first output beat, reported without a target | | up to 4,533 cycles on encode and 31,444 on decode, on 40-MB heavy slices | `make test` (`perf_enc`, `perf_dec`) |
| Slice estimate against coded slice data | within 2% | 0.42% largest on I and P slices at QP 22 and below, 0.72% on any slice of 1,024 bits or more, and est_bits equal to the model's on every CABAC slice. 0.09% largest on the 4:2:2 and 4:4:4 throughput slices. Below 1,024 bits the largest is 14.41% (see the known issues) | `make test` (scoreboard) |
| Slice estimate width, 46 bits | | all 46 bits compared with an independent sum, bits 32 to 40 seen set and clear | `make test` (`rate_wide_1`) |
| Rate query port | 16 lanes per cycle | 16 lanes of 10-bit ctxIdx every cycle, answered in 3 cycles, checked against the model over ctxIdx 0 to 1023 | `make test` (`rate_query`, `rate_query_444`) |
| CAVLC nonzero coefficients per cycle per slice, counted over the same span as bins per cycle, on the five 88-MB heavy libx264 CAVLC slices (`cavlc_i_heavy_qp18`, `cavlc_p_heavy_qp20`: three I slices and two mostly intra P slices, 99% to 100% of blocks coded) | | 0.95 lowest encode, 0.54 lowest decode. Lighter and smaller slices fall lower (see the known issues) | `make test` (`cavlc_perf`) |
| CAVLC coefficients per cycle, coefficient-heavy MBAFF and field I and P slices | | 0.933 lowest encode, 0.589 lowest decode | `make test` (`il_cavlc_perf`) |
| CAVLC coefficients per cycle, coefficient-heavy 4:2:2 and 4:4:4 I and P slices at 8 and 10 bits | | 0.957 lowest encode (4:2:2 10-bit), 0.621 lowest decode (4:2:2, 8 and 10 bits) | `make test` (`hi_cavlc_perf`) |
| CAVLC coefficients per cycle, libx264 4:2:2 and 4:4:4 CAVLC fixtures (16-MB pictures, so per-slice overhead weighs in) | | mean 0.605 to 0.921 encode and 0.352 to 0.548 decode by format and depth | `make test` (`hi_cavlc_perf`) |
| AXI bursts in flight | at least 8 each way | 53 read, 48 write (DMA testbench), 13 read, 14 write (top level) | `make test` (`dma_1` to `dma_3`, `dma_stress`) |
| Clock, layout by unit, WC and BC | 480 MHz, no negative setup or hold slack | met in all 14 units. The least setup slack at WC is +65.0 ps (`ez_enc_bin`), the scheduler has +72.2 ps and the decode bin loop +144.3 ps (`ez_dec_cabac`) | `make pnr` |
| Clock, full design, ASAP7 slow corner, synthesis estimate | 480 MHz with a 10% margin | the layout estimate meets the 1,875 ps that synthesis builds for with 3 ps to spare, on the decode engine's parser, and meets 2,083 ps. Runs on nearly the same RTL met it with 23 ps and 8 ps to spare and missed it by 1 ps, 20 ps and 104 ps, and release 1.1 missed by 115 ps | `make synth` |
| Size, full design | | 445,151 cells, 72,161 registers, 88,381 um2 (release 1.1: 338,809 cells, 61,225 registers, 69,797 um2). The context memory with its three banks of 1,024 contexts takes 14,698 um2 (6,648 with 460) and the rate estimator with its 1,024-entry query multiplexers 9,300 um2 (4,315) | `make synth` |
| Layout by unit, WC and BC | every net routed, no DRC violation, no negative slack, routed netlist proved equal to its RTL | all 14 units pass every check (see Layout by unit). Every routed netlist is proved equal to its RTL | `make pnr` |
| Equivalence of synthesis to the RTL, unit by unit | every unit proved | every unit's synthesized and routed netlists proved equal to its RTL, and the top's glue (208 cells) proved equal to its synthesis. The last whole `make equiv`, on the RTL before the repairs to the scheduler, record reader, record emitter and CAVLC decoder, proved all 14 units and the glue, 442,862 cells in 33 minutes | `make pnr`, `make equiv` |
| Gate-level test and reset from X | pass | the reset check and all ten tests pass on the 445,151-cell netlist (`enc_dram`, `dec_dram`, `enc_inter`, `dec_inter`, `il_gate_enc`, `il_gate_dec`, and `enc_422`, `enc_444`, `dec_422`, `dec_444` with CABAC and CAVLC slices at 8 to 12 bits), and ffmpeg decodes the 42 encoded slices | `make gate-test`, `make gate-reset` |
| Line and branch coverage of rtl/, Verilator on the coverage list | 90% | 98.3%, every exclusion with its reason in `dv/coverage_waivers.txt` | `make coverage` |
| Test plan cover points reached | all | 896 of 896 | `make coverage` |
| Formal proofs | | 25 runs pass: full proofs of the FIFO (flop and RAM), skid buffer, round-robin arbiter and the scheduler's arbiter (3 queues), bounded proofs of the scheduler's encode and decode engines (12 steps), the whole scheduler with completion rings of two and four (31 steps), the completion writer under ring moves and resizes (16), the stream port filter (11), the DMA read client (11) and write client (14), emulation prevention (10) and packer output (12), the neighbor store in MBAFF slices (30), the record reader's pair checks (16) and the decode record emitter's held MBs (13), and reach runs of the engines, the completion writer, the port filter, the DMA clients and the record emitter | `make formal` |
| Planted faults, 85 rows drawn across the units | each caught or proved equivalent, at most two waived | 76 killed by their tests, 7 proved equivalent (M39 only to 8 steps, see the known issues), 2 waived with their reasons. 10 rows left the table because their lines were rewritten away (4 of them by 4:2:2 and 4:4:4 coding, and M72 by the held-record change of the record emitter), 13 were drawn for the rewritten units, 12 on the interlaced logic, 15 on the 4:2:2 and 4:4:4 logic, 4 on the completion writer's rewrite after a ring move, 4 on the completion base written in two halves and the lookahead job kept over a disable, 1 on the flop form of the single-port RAM wrapper and 2 on the scheduler's view of the stream head | `make mutants` |
| CI run time | about half an hour | 30 minutes on 8 cores for 492 checks (`make test` 30 minutes, coverage 24, planted faults 16 and their proofs 3, proofs 11, all side by side), on a clean clone with an empty HOME. Earlier runs on the same machine took 48 minutes for 480 checks, 54 minutes for 478 and 23 minutes for 450, and release 1.1 47 minutes; the cause of that spread was not found | `.ci/run` |

`make test` passes every unit test and every top-level test (319 runs and the ffmpeg check). Every slice
the RTL encodes in the top-level tests, CABAC
and CAVLC, is wrapped with the testbench's own SPS and PPS and decodes in
ffmpeg with `-err_detect explode`, except the slices that use 16 reference
pictures, which the wrapper's frame numbers cannot give.

### Layout by unit

Each unit below was laid out on its own by `make pnr PNR_UNIT=<module>` on
3 cores, from the one `syn/config.mk` and `syn/constraints.sdc`, on a
machine shared with other runs, so runtimes are only a guide. All 14 were
laid out with the RTL and constraints of this release. Cells are counted
after synthesis and after layout, where the count takes in the clock tree
and every buffer that repair added but no fill or tap cell. Hold buffers are
those that hold repair inserted, with their share of the laid-out cells.
Slack is the flow's worst at 2,083 ps. Runtime covers layout and both
equivalence steps. Equivalence is proved in two steps, the RTL against the
unit's synthesized netlist and that netlist against the routed one.

| Unit | Cells, synthesis | Cells, layout | Hold buffers | Cell area (um2) | WC setup WNS (ps) | BC hold WNS (ps) | WC hold WNS (ps) | DRC | Unrouted nets | Runtime (s) | Equivalence | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `ez_dec_front` | 1,793 | 2,033 | 0 (0.0%) | 256.9 | 272.0 | 12.8 | 22.4 | 0 | 0 | 27 | proved | met |
| `ez_packer` | 4,625 | 5,311 | 54 (1.0%) | 691.7 | 425.7 | 8.3 | 17.1 | 0 | 0 | 30 | proved | met |
| `ez_enc_rec` | 8,696 | 11,381 | 543 (4.8%) | 1,425.1 | 327.9 | 12.2 | 22.6 | 0 | 0 | 37 | proved | met |
| `ez_dec_rec` | 3,959 | 5,186 | 5 (0.1%) | 2,877.2 | 167.4 | 14.9 | 28.4 | 0 | 0 | 46 | proved | met |
| `ez_axis_in` | 4,276 | 5,293 | 0 (0.0%) | 2,342.9 | 251.3 | 15.3 | 29.0 | 0 | 0 | 45 | proved | met |
| `ez_enc_bae` | 25,918 | 35,113 | 130 (0.4%) | 4,125.9 | 175.5 | 10.5 | 19.9 | 0 | 0 | 122 | proved | met |
| `ez_nbr_store` | 9,896 | 14,735 | 1,060 (7.2%) | 9,589.9 | 211.3 | 12.1 | 16.5 | 0 | 0 | 72 | proved | met |
| `ez_rate_est` | 60,577 | 78,954 | 397 (0.5%) | 10,770.8 | 762.1 | 10.5 | 17.4 | 0 | 0 | 203 | proved | met |
| `ez_enc_bin` | 32,714 | 39,625 | 1,445 (3.6%) | 12,953.4 | 65.0 | 11.1 | 15.1 | 0 | 0 | 121 | proved | met |
| `ez_ctx_mem` | 108,172 | 139,882 | 136 (0.1%) | 17,493.1 | 455.4 | 14.1 | 28.6 | 0 | 0 | 182 | proved | met |
| `ez_cavlc_enc` | 20,599 | 22,629 | 357 (1.6%) | 3,999.6 | 345.3 | 13.3 | 34.7 | 0 | 0 | 61 | proved | met |
| `ez_sched` | 52,328 | 58,765 | 1,237 (2.1%) | 8,816.4 | 72.2 | 11.2 | 20.2 | 0 | 0 | 188 | proved | met |
| `ez_dec_cabac` | 79,778 | 94,189 | 1,018 (1.1%) | 11,646.2 | 144.3 | 10.0 | 30.2 | 0 | 0 | 213 | proved | met |
| `ez_dma` | 35,331 | 44,246 | 3,929 (8.9%) | 11,959.6 | 201.1 | 10.5 | 22.7 | 0 | 0 | 86 | proved | met |

The settings differ by unit in two places only. Five units (the record
reader, the arithmetic encoder, the rate estimator, the context memory and
the decode engine) have more port bits than the die edge holds at two
tracks between pins, so their pins go on every track. The die is sized at
40% utilization, but the context memory's at 16%, because its 21,665 port
bits need a longer edge than its cells, and the binarizer's at 30%, because
its 28 tiles stand five to a column and at 40% leave about 1 um between
them, which sent every net across a pair of columns over the tiles on M6.
Every unit with SRAM tiles (the scheduler, the DMA, the stream input, the
binarizer, the CAVLC encoder, the record emitter and the decoder's neighbor
store) places them by one rule, in columns whose pin edges face a channel
of cells, with each pin centred on an M4 and an M5 track and vias kept off
the pins. Both the minimum and the maximum input delays are timed from the
clock pin of one of the unit's own registers, the one that the tree reaches
first once it is built, because every input is launched by a register of a
neighboring unit on the same tree. That keeps hold buffers at most 8.9% of a
unit's cells (the DMA), against up to 31% when the minimum delays were timed
from the ideal clock. It also charges the insertion delay to every path that
starts at an input, which takes most setup slack in the units with deep
trees and in paths that cross a unit from port to port.
