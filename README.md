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
- CABAC encode of I, P and B slices in 4:2:0 and 4:0:0, with the 8x8
  transform and I_PCM: record reader and checks, binarizer with
  neighbor-based context selection and a 512-MB line buffer, context memory
  with a 16-lane init engine, arithmetic encoder taking two regular bins and
  a bypass group per cycle, NAL packer with emulation prevention.
- CABAC decode of I, P and B slices in 4:2:0 and 4:0:0: front end with
  start-code search and emulation prevention removal, two-bin arithmetic
  decoder with syntax parser for every MB and sub-MB type, record emitter to
  m_axis or memory, error detection with resume at the next slice.
- CAVLC encode and decode of I, P and B slices in 4:2:0 and 4:0:0, sharing
  the neighbor store, packer, front end and record emitter of each path.
- Rate estimator: 16-lane query port over the snapshot of the encode
  context states, answered in three cycles, and a 46-bit slice estimate
  priced from the states the arithmetic encoder reads, which never wraps.
- A transaction-level reference model in C (CABAC and CAVLC, I, P and B),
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
`make coverage` reruns both test lists under Verilator for line, branch and
cover-point coverage, and `make mutants` runs the planted-fault table.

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
netlist against its RTL. The whole design (about 322,000 cells) is past what
the router closes in one piece, so no layout of the whole is made.
`make pnr PNR_UNIT=ez_dma` takes one unit. `make equiv`
synthesizes each unit of the top on its own and proves it equal to its RTL,
then proves the top's own logic with the units as black boxes.
`make gate-test` and `make gate-reset` run top-level tests and a reset check
on the synthesized netlist. `tools/README.rst` names the tool of each step.

## Measured results

This is not a release. Seven of the 14 units pass `make pnr`, and the other
seven do not close their layout. The decode loop misses the synthesis
margin and the gate-level decode tests stall from X, as the known issues
say. The figures below come from the runs named in the last
column, on the seeds of the test lists, and targets are those of the
requirements. Throughput is counted at the ports and the slice gap by a
testbench probe at the coders' bin interfaces, as the interface
specification's section Performance defines them, with bins from the model.

| Figure | Target | Measured | Run |
| --- | --- | --- | --- |
| Encode bins per cycle per slice, coefficient-heavy I slices at QP 22 and below, 10% W stall | at least 2.0 | 2.73 lowest on random slices, 2.22 on the libx264 I streams | `make test` (`perf_enc`) |
| Encode bins per cycle per slice, coefficient-heavy P slices | at least 2.0 | 2.74 lowest on random slices, 2.12 on the libx264 P stream | `make test` (`perf_enc_p`) |
| Decode bins per cycle per slice, same I streams, 10% m_axis stall | at least 1.4 | 1.59 lowest on random slices, 1.70 on the libx264 I streams | `make test` (`perf_dec`) |
| Decode bins per cycle per slice, same P streams | at least 1.4 | 1.61 lowest on random slices, 1.63 on the libx264 P stream | `make test` (`perf_dec_p`) |
| Slice gap, encode, slices of different queues, reads of 40 to 60 and of 128 cycles | at most 100 cycles | 84 largest (stream-fed, a CABAC slice followed by a CAVLC one), 83 batch beside an empty live queue, 42 CABAC DRAM-fed, 27 CAVLC. Under the Verilator build's random stream `gap` saw at most 90, after a CABAC slice that ends in an I_PCM MB | `make test`, `make coverage` (`gap`, `perf_enc`) |
| Slice gap, decode | at most 100 cycles | 42 largest on CABAC, 39 on CAVLC | `make test` (`gap`, `perf_dec`) |
| First input beat to first output beat, reported without a target | | up to 4,551 cycles on encode and 31,447 on decode, on 40-MB heavy slices | `make test` (`perf_enc`, `perf_dec`) |
| Slice estimate against coded slice data | within 2% | 0.42% largest on slices of 1,024 bits or more, I and P at QP 22 and below included, and est_bits equal to the model's on every CABAC slice. Below 1,024 bits the largest is 13.06% on a 14-bit slice | `make test` (scoreboard) |
| Rate query port | 16 lanes per cycle | 16 lanes every cycle, answered in 3 cycles, 8,850 responses checked against the model | `make test` (`rate_query`) |
| CAVLC coefficients per cycle, coefficient-heavy fixtures | | 0.95 lowest encode, 0.54 lowest decode | `make test` (`cavlc_perf`) |
| AXI bursts in flight | at least 8 each way | 53 read, 48 write (DMA testbench), 16 read, 14 write (top level) | `make test` (`dma_1` to `dma_3`, `dma_stress`) |
| Clock, full design, ASAP7 slow corner | 480 MHz with a 10% margin | the layout estimate meets 2,083 ps with 183 ps to spare, 25 ps short of the 1,875 ps that synthesis builds for. Before wide nets are buffered the decode engine's worst endpoint is at -149 ps and six units are short of the 208 ps margin (see the known issues) | `make synth` |
| Size, full design | | 322,646 cells, 58,395 registers, 60,752 um2 | `make synth` |
| Layout by unit, WC and BC | every net routed, no DRC violation, no negative slack, routed netlist proved equal to its RTL | does not close: 7 of the 14 units pass every check, equivalence of both steps included (decoder front end, packer, arithmetic encoder, rate estimator, context memory, CAVLC encoder and CABAC decoder). 5 units with SRAM tiles keep router violations, the record reader misses hold and the scheduler did not finish routing (see Layout by unit) | `make pnr PNR_UNIT=<module>` |
| Equivalence of synthesis to the RTL, unit by unit | every unit proved | all 14 units and the top's glue proved, 333,198 cells in all, in 17 minutes with one thread for each tool. The whole design at once gave no answer within an hour | `make equiv` |
| Gate-level test and reset from X | pass | on the netlist of the current RTL the reset check passes, `enc_dram` and `enc_inter` pass, and `dec_dram` and `dec_inter` stall from X in unreset context windows of the decode engine (see the known issues) | `make gate-test`, `make gate-reset` |
| Line and branch coverage of rtl/, Verilator on both test lists | 90% | 98.7%, every exclusion with its reason in `dv/coverage_waivers.txt` | `make coverage` |
| Test plan cover points reached | all | 244 of 244 | `make coverage` |
| Formal proofs | | 17 runs pass: full proofs of the FIFO (flop and RAM), skid buffer, round-robin arbiter and the scheduler's arbiter (3 queues), bounded proofs of the scheduler's encode and decode engines (12 steps), the stream port filter (11), the DMA read client (11) and write client (14), emulation prevention (10) and packer output (12), and reach runs of the engines, the port filter and the DMA clients | `make formal` |
| Planted faults, 52 rows drawn across the units | each caught or proved equivalent, at most two waived | 45 killed by their tests, 5 proved equivalent, 2 waived with their reasons. 4 rows left the table because their lines were rewritten away, and 12 were drawn for the rewritten units | `make mutants` |

`make test` passes every unit test and every top-level test. Every slice
the RTL encodes in the top-level tests, CABAC
and CAVLC, is wrapped with the testbench's own SPS and PPS and decodes in
ffmpeg with `-err_detect explode`, except the slices that use 16 reference
pictures, which the wrapper's frame numbers cannot give.

### Layout by unit

Each unit below was laid out on its own by `make pnr PNR_UNIT=<module>` on
3 cores, from the one `syn/config.mk` and `syn/constraints.sdc`, on a
machine shared with other runs. Cells are counted after synthesis and after
layout, where the count takes in the clock tree and every buffer that repair
added but no fill or tap cell. Slack is the flow's worst at 2,083 ps, and
runtime is that of the layout. Equivalence is proved in two steps, the RTL
against the unit's synthesized netlist and that netlist against the routed
one. The record reader (`ez_enc_rec`) and the scheduler (`ez_sched`) were
laid out on the RTL before the last fixes to their abort handling and to the
early context init, and have not been laid out since.

| Unit | Cells, synthesis | Cells, layout | WC setup WNS (ps) | BC hold WNS (ps) | DRC | Unrouted nets | Runtime (s) | Equivalence | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `ez_dec_front` | 1,793 | 2,803 | 343.9 | 10.0 | 0 | 0 | 112 | proved | met |
| `ez_packer` | 4,653 | 7,373 | 400.2 | 9.2 | 0 | 0 | 103 | proved | met |
| `ez_enc_rec` | 5,201 | 10,521 | 517.8 | -61.5 | 0 | 0 | 97 | not run | hold fails from input ports (-85.3 ps at WC), repair stopped at its buffer limit |
| `ez_dec_rec` | 3,634 | not reached | not reached | not reached | 325 | not reached | 136 | not reached | violations left, stopped at the final report |
| `ez_axis_in` | 4,276 | not reached | not reached | not reached | 1,058 | not reached | 89 | not reached | violations left, stopped at the final report |
| `ez_enc_bae` | 19,642 | 30,097 | 144.5 | 8.9 | 0 | 0 | 499 | proved | met |
| `ez_nbr_store` | 3,280 | not reached | not reached | not reached | 59 | not reached | 159 | not reached | violations left, stopped at the final report |
| `ez_rate_est` | 30,738 | 42,991 | 594.3 | 11.3 | 0 | 0 | 601 | proved | met |
| `ez_enc_bin` | 21,582 | not reached | not reached | not reached | 1,982 | not reached | 239 | not reached | violations left, stopped at the final report |
| `ez_ctx_mem` | 48,474 | 81,115 | 404.5 | 4.8 | 0 | 0 | 381 | proved | met |
| `ez_cavlc_enc` | 47,799 | 68,298 | 333.4 | 7.5 | 0 | 0 | 250 | proved | met |
| `ez_sched` | 45,332 | not reached | not reached | not reached | 2 at the last round | not reached | about 1,430 | not run | stopped by hand in the 20th round of detailed routing |
| `ez_dec_cabac` | 61,100 | 99,675 | 28.6 | 8.1 | 0 | 0 | 471 | proved | met |
| `ez_dma` | 35,331 | not reached | not reached | not reached | 1,842 | not reached | 472 | not reached | violations left, stopped at the final report |

The worst setup path runs from `rbsp_ready` to `rd_ready` in the decoder
front end, from `hdr_valid` to `hdr_ready` in the packer, from `tap_end` to
`done_est[44]` in the rate estimator, from `ej_job[128]` to
`u_pack.total_reg[14]` in the CAVLC encoder and from `aresetn` to
`job_reg[128]` in the CABAC decoder.

Where the router left violations the flow stops at its final report,
because extraction refuses the shorts, so slack and unrouted nets are not
known for those units and their routed netlists are not checked.
