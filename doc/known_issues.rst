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
       in ``make test`` is 13% on a 12-bit slice, and 0.42% at 1,024 bits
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
   * - Layout, equivalence and gate-level runs not done
     - ``make pnr``, the equivalence proof of the routed netlist and the
       gate-level test from X have not been run. They are release checks
       outside the per-landing CI. ``make synth`` has been run (see the
       README).
   * - Read client rewind outside the formal proofs
     - The bounded proof of the DMA read client elaborates the client
       without its rewind, as client 0 of the design is built, and the
       bound twins of its properties do not model a rewind, so the unit run
       with them (``dma_sva_1``) turns rewinds off. The rewind of clients 1
       to 3 is checked only by simulation: ``dma_1`` to ``dma_3`` compare
       every beat read after a rewind with memory, and ``sched_1`` to
       ``sched_3`` check the scheduler's side of it.
   * - Decode bin loop short of the synthesis margin
     - Synthesis before wires should leave every path 10% of the period
       (208 ps). The two-bin decode loop does not, and pipelining it would
       lose the bin pairs that the 1.4 bins per cycle target needs. In
       ``make synth`` the decode engine's worst slack is -472 ps, from the
       inter unit's ``prefix_reg`` through the request, both bins and the
       parser's handling of them into the residual block parser's registered
       request states (``state_b1_reg``), and the layout estimate of that run
       misses the clock by 1 ps on the same loop. The window slots do not
       hold their rLPS rows, so the arithmetic decoder still reads rangeTabLPS
       after the parser's request multiplexer. Holding them needs request
       ports through the parser.
   * - Full design misses 480 MHz by the layout estimate
     - ``make synth`` gives 321,081 cells, 57,876 registers and 60,834 um2,
       and its estimate of the layout misses the 2,083 ps clock by 79 ps on
       the decode bin loop above (by 16 ps in the run before, with the
       decoder unchanged). Besides that loop and the encode path below, the
       worst endpoints of these units are short of the 208 ps margin before
       wide nets are buffered in the same run: the decoder front end
       (-196 ps), the DMA (-188 ps, a read client's
       ``slot_cons_left_reg``), the CAVLC encoder (-101 ps, the MB step),
       the scheduler (-91 ps, ``u_queues/sx_claim_queue_reg``), the stream
       input (-13 ps), the decode neighbor store (+148 ps) and the context
       init (+159 ps).
   * - Encode path short of the synthesis margin
     - The range loop, the binarizer's residual unit, the packer and the
       encoders' output skid buffers no longer appear among the worst eight
       endpoints of their units in ``make synth``, and the packer's worst is
       +391 ps. The arithmetic encoder's worst is +48 ps, at the bypass
       product of its low stage, which synthesis builds small because the
       clock alone does not ask for more. The binarizer's worst is +23 ps,
       at the MB unit's ``item_reg``, and its lane skid buffer follows at
       +33 ps. In other runs the inter unit's lanes into the lane skid
       buffer reached -215 ps, its state register -98 ps and the neighbor
       store's response enables -67 ps. Runs of nearly the same source move
       these figures by 100 ps and more, because synthesis aims at the clock
       and its 50 ps uncertainty and not at the margin.
