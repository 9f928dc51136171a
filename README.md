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
  queues, and a one-job lookahead per engine.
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
  context states, answered in three cycles, and a slice estimate priced from
  the states the arithmetic encoder reads.
- A transaction-level reference model in C (CABAC and CAVLC, I, P and B),
  a class-based constrained-random testbench with a scoreboard, unit
  testbenches for the hardest units, bound assertion checkers, formal proofs
  of the common modules and a table of planted faults.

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
make lint elab test formal coverage mutants
```

`make lint` runs Verilator with `-Wall` and slang on the shipped build,
`make elab` checks the whole design for latches, loops and undriven or
multiply driven nets in synthesis, and `make test` runs every unit and
top-level test on fixed seeds with assertions on, then decodes every
RTL-encoded slice in ffmpeg. `make formal` runs the SymbiYosys proofs,
`make coverage` reruns both test lists under Verilator for line, branch and
cover-point coverage, and `make mutants` runs the planted-fault table.
`make synth` synthesizes the full design, reports the worst paths and area
of each unit and is not part of CI. CI runs `.ci/run`, which installs ffmpeg
and calls the command above, in about 45 minutes on 8 cores.

## Measured results

The figures below come from the runs named in the last column, on the
seeds of the test lists. Targets are those of the requirements. Throughput
and gaps are counted by the testbench at the ports as the interface
specification's section Performance defines them, with bins from the model.

| Figure | Target | Measured | Run |
| --- | --- | --- | --- |
| Encode bins per cycle per slice, coefficient-heavy I slices at QP 22 and below, 10% W stall | at least 2.0 | 2.73 lowest on random slices, 2.21 on the libx264 I streams | `make test` (`perf_enc`) |
| Encode bins per cycle per slice, coefficient-heavy P slices | at least 2.0 | 2.73 lowest on random slices, 2.115 on the libx264 P stream | `make test` (`perf_enc_p`) |
| Decode bins per cycle per slice, same I streams, 10% m_axis stall | at least 1.4 | 1.63 lowest on random slices, 1.81 on the libx264 I streams | `make test` (`perf_dec`) |
| Decode bins per cycle per slice, same P streams | at least 1.4 | 1.63 lowest on random slices, 1.75 on the libx264 P stream | `make test` (`perf_dec_p`) |
| Slice gap, encode, slices of different queues | at most 100 cycles | 113 largest, 92.5 mean on 6-MB slices (missed, see the known issues) | `make test` (`gap`, `perf_enc`) |
| Slice gap, decode | at most 100 cycles | 583 largest on 6-MB slices, 2,093 on heavy slices, spent decoding the next slice's first MB (missed) | `make test` (`gap`, `perf_dec`) |
| Slice estimate against coded slice data | within 2% | 0.42% largest on slices of 1,024 bits or more, I and P at QP 22 and below included, and est_bits equal to the model's on every CABAC slice. Below 1,024 bits the largest is 13% on a 12-bit slice | `make test` (scoreboard) |
| Rate query port | 16 lanes per cycle | 16 lanes every cycle, answered in 3 cycles, 8,856 responses checked against the model | `make test` (`rate_query`) |
| CAVLC coefficients per cycle, coefficient-heavy fixtures | | 0.95 lowest encode, 0.54 lowest decode | `make test` (`cavlc_perf`) |
| AXI bursts in flight | at least 8 each way | 51 read, 48 write (DMA testbench), 12 read, 14 write (top level) | `make test` (`dma_1`, `gap`) |
| Clock, full design, ASAP7 slow corner | 480 MHz | missed by 79 ps by the synthesis estimate of the layout, worst path in the decode bin loop (see the known issues) | `make synth` |
| Size, full design | | 321,081 cells, 57,876 registers, 60,834 um2, of which the rate estimator (query port and slice estimate) 4,255 um2 | `make synth` |
| Line and branch coverage of rtl/, Verilator on both test lists | 90% | 98.5% (9 unreachable case defaults excluded, each with its reason) | `make coverage` |
| Test plan cover points reached | all | 19 of 19 | `make coverage` |
| Formal proofs | | 10 runs pass: full proofs of the FIFO (flop and RAM), skid buffer and arbiter, bounded proofs of the DMA read client (11 steps), write client (14), emulation prevention (10) and packer output (12), and two reach checks of the DMA proofs | `make formal` |
| Planted faults, 44 rows drawn across the units (the first 30, less 4 whose lines were rewritten, and 18 drawn for the new and split units) | each caught or proved equivalent, at most two waived | 37 killed by their tests, 5 proved equivalent, 2 waived with their reasons | `make mutants` |

`make test` passes every unit test and every top-level test except the
known failures of `doc/known_issues.rst`, which all fail on the slice gap
alone. Every slice the RTL encodes in the top-level tests, CABAC and CAVLC,
is wrapped with the testbench's own SPS and PPS and decodes in ffmpeg with
`-err_detect explode`. Layout (`make pnr`), the equivalence proof of a
routed netlist and the gate-level test have not been run.
