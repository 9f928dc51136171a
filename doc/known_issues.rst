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
   * - Slice gap counted at the ports above 100 cycles
     - Throughput meets its targets (lowest slice 2.12 bins per cycle on
       encode, 1.63 on decode), but the gap between slices of different
       queues does not. The lookahead reads the next slice's input long
       before the gap, so the gap is the time to code that slice's first
       output. On encode, the write client issues the first burst a few
       cycles after the first bitstream beat reaches it. The gap is 74 to
       114 cycles in ``gap`` and ``perf_enc``, nearly all of it spent before
       that beat arrives. On decode, the first record waits for the whole
       first MB, about 0.6 cycles per bin of that MB, which gives up to 584
       cycles on 6-MB slices, whether the records go to ``m_axis`` or to
       memory, and 2,093 on heavy slices. ``gap``, ``perf_enc``,
       ``perf_enc_p``, ``perf_dec`` and ``perf_dec_p`` fail on the gap
       alone.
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
   * - One next-state table in each engine
     - The arithmetic decoder reads rangeTabLPS from the ROM module that the
       encoder uses, but keeps its own copy of the transIdxLPS table,
       because the encoder's copy sits inside its context stage.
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
       ``make synth`` the decode engine's worst slack is -438 ps,
       from the inter unit's ``prefix_reg`` through the request, both bins
       and the bits used into the arithmetic decoder's ``count_reg`` and
       ``buf_reg``, and the layout estimate of that run misses the clock
       by 137 ps on the same loop. The residual and inter context windows
       follow at -286 ps and -260 ps, and the CAVLC decoder's bit window
       at -229 ps.
   * - Full design misses 480 MHz by the layout estimate
     - ``make synth`` gives 317,792 cells, 56,608 registers and 60,196 um2,
       and its estimate of the layout misses the 2,083 ps clock by 63 ps on
       the decode bin loop below. Besides the two loops below, the worst
       endpoints of these units are short of the 208 ps margin before wide
       nets are buffered: the binarizer (-177 ps, ``u_resid/coef_reg``
       through the bundle former's ready), the DMA (-45 ps, a write
       client's count of buffered beats), the CAVLC encoder (-142 ps, the walker's run
       sums), the scheduler (-76 ps, the head cache's fill arbiter from the
       stream head, and the completion address), the packer (-34 ps), the
       decoder front end (-68 ps, the accumulator fill count after the skip
       count), the context init
       (+4 ps), the stream input (+122 ps) and the decode neighbor store
       (+145 ps). Two rounds of pipelining were run on them and the paths
       above remain.
   * - Encode range loop short of the synthesis margin
     - The arithmetic encoder's range loop codes both regular bins of a
       bundle in one cycle, and splitting it would lose the two bins per
       cycle. In ``make synth`` its worst slack is -86 ps at ``range_reg``
       and -17 ps at the bypass range that the low stage takes from it.
       Repeated runs of the same source move these figures by up to about
       100 ps. The CAVLC encoder's MB step is at -121 ps, and the output
       skid buffers of both encoders at -19 ps and -30 ps, where the
       packer's ready enables their data registers.
