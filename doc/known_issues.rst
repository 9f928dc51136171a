Known issues
============

Each entry is a feature not yet built, a target not yet met, a check not yet
run or a test that fails. A failing test named here is listed in
``dv/known_failures.txt``, stays in the test list and is reported as a known
failure by ``make test``, which does not fail on it. A release has none of
these.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason and figure
   * - est_bits above 32 bits not reached by a test
     - est_bits is 46 bits, and the model and the scoreboard compare all 46.
       A slice needs more than 16,777,215 bits of estimate (about 2 MB of
       slice data) to set bit 32, which would take millions of cycles, so
       no test of the list sets the upper field (completion bits 95:82).
       ``est_swing`` compares a slice whose price swings from MB to MB, far
       below that size.
   * - Estimate of slices under 1,024 bits outside 2%
     - The estimate prices bins from probabilities, so a slice of a few
       bins can miss by more than 2% however it is priced. After the
       terminate pricing was corrected the largest error below 1,024 bits
       in ``make test`` is 13.02% on a 12-bit slice, and 0.42% at 1,024 bits
       and above. Such slices are reported, not failed.
   * - CAVLC encoder below one coefficient per cycle
     - The walker codes a block of n coefficients in n cycles, but MB header
       items and MB boundaries take cycles of their own, so the
       coefficient-heavy fixtures reach 0.95 coefficients per cycle at the
       lowest (``cavlc_perf``). The CAVLC decoder takes one coeff_token,
       level, total_zeros or run_before per cycle, which is 0.54
       coefficients per cycle on the same slices.
   * - Bank-served decode bins take two cycles
     - A bin whose context is in no requester's window waits one cycle
       while the arithmetic decoder loads it into a slot, so that the bank
       is never read inside the bin loop, and a second bin that would need
       the bank is not paired (the first mb_type bin after mb_skip_flag in
       P and B slices). This costs 1% to 7% of the decode rate. The lowest
       slice of ``perf_dec`` and ``perf_dec_p`` falls from 1.63 to 1.59 bins
       per cycle, and the heavy I-slice fixtures from 1.81 to 1.70.
       Loading the slot a cycle earlier needs the parser to form its next
       bank request one cycle ahead.
   * - Read client rewind outside the formal proofs
     - The bounded proof of the DMA read client elaborates the client
       without its rewind, as client 0 of the design is built, and the
       bound twins of its properties do not model a rewind, so the unit run
       with them (``dma_sva_1``) turns rewinds off. The rewind of clients 1
       to 3 is checked only by simulation: ``dma_1`` to ``dma_3`` compare
       every beat read after a rewind with memory, and ``sched_1`` to
       ``sched_3`` check the scheduler's side of it.
   * - Decode bin loop short of the synthesis margin
     - ``make synth`` builds for 1,875 ps (the clock less its 10% margin),
       and its estimate of the layout meets that with 8 ps to spare, so the
       2,083 ps clock is met with 216 ps. Before wide nets are buffered the
       decode engine's worst endpoint is still at -257 ps against 2,083 ps,
       on the residual block parser's registered request states
       (``state_b0_reg``), reached from the inter unit's request registers
       through the arithmetic decoder's bins. Two rounds were run on this
       loop. The window slots do not hold their rLPS rows, so the arithmetic
       decoder still reads rangeTabLPS after the parser's request
       multiplexer, and the bit buffer hands the loop a 64-bit register
       shifted by the registered used count rather than a window selected
       after both used counts. Holding the rows needs request ports through
       the parser.
   * - Abort during a descriptor load not tested at the top level
     - A DRAM-fed job whose queue was aborted while its descriptor was
       loaded was offered to an idle engine without its input or header
       tail read, and the engine then waited for beats that never came
       (row 34 of the design review). The scheduler now drops such a job,
       and the scheduler's unit test sweeps the abort across the load. No
       top-level test aborts a queue within the 14 cycles of an encode
       load or the 6 of a decode load, so at the top level the case is
       covered only by the scheduler's checker, which fails on any DRAM-fed
       job offered with its abort bit.
   * - Units short of the 208 ps margin before wide nets are buffered
     - In the same ``make synth`` run every other unit has positive slack,
       but these worst endpoints are short of 208 ps: the DMA (+5 ps, a read
       client's ``slot_zero_reg``), the decoder front end (+69 ps), the
       binarizer (+113 ps, the neighbor store's response), the stream input
       (+125 ps), the scheduler (+134 ps, the head cache's fill arbiter) and
       the CAVLC encoder (+156 ps). The CAVLC decoder sits inside the decode
       engine and is not reported apart.
   * - Layout does not close
     - ``make pnr`` was run twice on the RTL as it stood before the last
       round of timing work (317,792 cells), laid out whole. After the clock
       tree the worst setup slack was -25.8 ps at WC and the worst hold slack
       0.0 ps at BC. Detailed routing then stopped with 10,066 violations
       left after five rounds and nets unrouted, so no routed figure exists.
       The first equivalence step (the RTL against the synthesized netlist)
       gave no answer within its hour and fails. The layout has not been run
       on the current RTL, and it has not been split unit by unit.
   * - Gate-level runs on the earlier netlist only
     - ``make gate-test`` and ``make gate-reset`` passed on the netlist of the
       RTL before the last round of timing work, and have not been rerun on
       the current RTL.
   * - Live start bound and whole-scheduler order not proved
     - The formal proofs bound the arbiter's picks and the engine's offer of
       its lookahead job, but not the whole time from the end of a running
       slice to the start of a live job. Ring order per queue, ownership
       across the two engines and the completion-ring check are held by the
       bound twins in simulation only, since a proof of the whole scheduler
       at its ports did not reach a completion in 20 steps.
