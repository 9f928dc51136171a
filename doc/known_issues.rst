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
   * - est_bits above bit 40 not reached, and bits 45:32 not set at the top level
     - est_bits is 46 bits, and the model and the scoreboard compare all 46.
       A slice needs more than 16,777,215 bits of estimate (about 2 MB of
       slice data) to set bit 32, which would take millions of cycles, so no
       top-level test sets the upper field (completion bits 95:82), and
       ``est_swing`` stays far below that size. The rate estimator's unit
       test ``rate_wide_1`` drives about 58 million taps through its own
       port and compares all 46 bits with a sum kept in the testbench, at
       the end of two jobs whose upper fields end at 0xAA and 0x155, so
       every bit from 32 to 40 is seen set and clear. Bits 41 to 45 are set
       by no test. The specification's largest slice (2^18 MBs, about
       9.46 * 10^12) sets bit 43, and reaching it takes about 216 million
       taps, which the coverage build runs in over ten minutes.
   * - Estimate of slices under 1,024 bits outside 2%
     - The estimate prices bins from probabilities, so a slice of a few
       bins can miss by more than 2% however it is priced. After the
       terminate pricing was corrected the largest error below 1,024 bits
       in ``make test`` is 13.06% on a 14-bit slice, and 0.42% at 1,024 bits
       and above. A ``rate_query`` run under Verilator on a seed outside the
       list saw 22.14% on a 9-bit slice. Such slices are reported, not
       failed.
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
       and its estimate of the layout misses that by 25 ps, so the 2,083 ps
       clock is met with 183 ps to spare. Before wide nets are buffered the
       decode engine's worst endpoint is still at -149 ps against 2,083 ps,
       on the residual block parser's registered request states
       (``state_b1_reg``), reached from the inter unit's window slots
       through the arithmetic decoder's bins. Two rounds were run on this
       loop. The window slots do not hold their rLPS rows, so the arithmetic
       decoder still reads rangeTabLPS after the parser's request
       multiplexer, and the bit buffer hands the loop a 64-bit register
       shifted by the registered used count rather than a window selected
       after both used counts. Holding the rows needs request ports through
       the parser.
   * - Units short of the 208 ps margin before wide nets are buffered
     - In the same ``make synth`` run every other unit has positive slack,
       but these worst endpoints are short of 208 ps: the decoder front end
       (+90 ps, ``fill_reg``), the scheduler (+99 ps, the head cache's fill
       arbiter), the binarizer (+101 ps, the neighbor store's response), the
       DMA (+121 ps, a read client's ``slot_one_reg``), the arithmetic
       encoder (+146 ps) and the context memory (+199 ps, the init engine's
       products). The CAVLC decoder sits inside the decode engine and is not
       reported apart.
   * - Layout does not close
     - The whole design (about 322,000 cells) stopped in detailed routing
       with 10,066 violations, so ``make pnr`` lays it out unit by unit.
       Seven of the 14 units pass every check on the current RTL, with
       both equivalence steps proved (the decoder front end, packer,
       arithmetic encoder, rate estimator, context memory, CAVLC encoder and
       CABAC decoder), with the figures in the README. The five units with
       SRAM tiles that finished routing all kept violations. The binarizer
       left 1,982 (in its own neighbor store), the DMA 1,842, the stream
       input 1,058, the record emitter 325 and the decoder's neighbor store
       59. Most lie on M4 at the tiles' pins, between a pin's wire and the
       end of a tile power rail or the tile's blockage. A halo of 6 um in
       place of 2 um took the DMA only from 2,879 to 1,842. For these units
       the flow stops at its final report, because extraction refuses the
       shorts, so their slack is not known and their routed netlists are
       not checked. The DMA's hold repair also reached its buffer limit and
       left 6,511 hold violations after global routing. The encoder's record
       reader routes clean, but its hold repair stopped at its buffer limit
       and hold misses by 85.3 ps at WC and 61.5 ps at BC on paths from its
       input ports. The scheduler was stopped by hand in its 20th round of
       detailed routing, with between 2 and 20 violations a round. The
       record reader and the scheduler were laid out on the RTL before the
       last fixes to their abort handling and the early context init.
   * - Hold buffers make up to 31% of a unit's cells
     - The clock uncertainty of 50 ps applies to hold as well as setup, and
       the repair adds 10 ps, so every short path between registers gets a
       chain of buffers at BC. Of the laid-out cells, hold buffers are 30,508
       of 99,675 in the CABAC decoder, 18,303 of 68,298 in the CAVLC encoder
       and 3,335 of 42,991 in the rate estimator. Only 866 of the decoder's
       are fed from its ports through buffers alone, so most sit between
       registers. Inputs are timed from the clock at the port while their
       registers see the clock tree (about 200 ps at WC), so the reset and
       the data inputs are repaired for more hold than a path between units
       needs. The decoder's worst setup path (+28.6 ps) runs from
       ``aresetn`` through 26 of these buffers.
   * - Gate-level decode stalls from X
     - On the netlist of the current RTL (322,016 cells) ``make gate-reset``
       passes, and ``make gate-test`` passes ``enc_dram`` and ``enc_inter``
       but fails both decode tests. ``dec_dram`` completes none of its 8 jobs
       and ``dec_inter`` none of its 16 in 400,000 cycles. The same tests
       pass in RTL from X. The decode
       engine's context windows (``u_resid.state_a_reg``, ``state_b0_reg``,
       ``state_b1_reg`` and ``u_inter.window_reg``) have no reset and hold X
       until loaded. In the synthesized logic their X reaches the engine's
       context at the first decision of the first job, and from there the
       decoder's handshakes. The decode engine's own netlist, proved equal
       to its RTL by ``make equiv``, fails ``dec_dram`` from X with every
       other unit in RTL, and passes it from a random start state, so we take
       the cause to be X in the simulation rather than a fault of the
       netlist. Each of the other 13 unit netlists passes ``dec_dram`` from X
       in the same way. Resetting these windows would end the case, but they sit on
       the decode loop, which already misses the synthesis margin.
   * - Whole-scheduler order proved only near reset
     - The whole-scheduler proofs (``ez_sched_ring2``, ``ez_sched_ring4``)
       are bounded at 31 steps from reset. That reaches the first job of each
       queue on both engines, but no replacement and no second completion of
       one queue. Ring order across several jobs, the replacement rules and
       single ownership after a replacement are held by the scheduler job
       checker in simulation only (``sched_job_1``, ``sched_job_2``). A
       deeper or full proof did not finish: each step past 31 takes minutes,
       and a 25-minute PDR run proved nothing, because the 16-queue state
       stays in the model (the scheduler has no queue-count parameter) and an
       encode load alone takes 12 cycles.
   * - Live start bound not proved
     - The whole-scheduler proof states the rule: a live job ready for 24
       cycles when the engine asks is handed over next, within 6 cycles,
       with memory answering within 2 cycles. No such ask lies within its 31
       steps, so only the simulation checker holds it, counting its wait in
       cycles when the engine and its command ports are free. Readiness
       counts only once the queue's head descriptor is cached, because a
       queue stays eligible while its head is fetched and head-cache fills
       can queue behind other queues' fills.
