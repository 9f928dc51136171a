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
   * - One next-state table in each engine
     - The arithmetic decoder reads rangeTabLPS from the ROM module that the
       encoder uses, but keeps its own copy of the transIdxLPS table,
       because the encoder's copy sits inside its context stage.
   * - Layout, equivalence and gate-level runs not done
     - ``make pnr``, the equivalence proof of the routed netlist and the
       gate-level test from X have not been run. They are release checks
       outside the per-landing CI. ``make synth`` has been run (see the
       README).
   * - Slice gap of deferred batch jobs above 100 cycles
     - A batch job picked while a live queue of its engine is enabled reads
       its input only when the engine asks for its next job, so the memory
       read latency is not hidden behind the running slice. The last round
       of ``gap`` runs batch queues beside an empty live queue on each
       engine and counts the gap at the coders. With reads of 40 to 60
       cycles the largest gap is 98 cycles on seed 44 and 138 on seed 45
       (encode). With reads of 128 cycles it is 176 on encode and 169 on
       decode. Every other round of ``gap`` and every throughput test stays
       under 100 cycles at either latency, so ``gap`` fails on this round
       alone. The fix is the replacement of a batch lookahead job whose
       input was read at its pick.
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
       through the bundle former's ready), the DMA (-170 ps, a write
       client's address), the CAVLC encoder (-142 ps, the walker's run
       sums), the scheduler (-41 ps, a head-cache command address), the
       packer (-34 ps), the decoder front end (-17 ps), the context init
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
