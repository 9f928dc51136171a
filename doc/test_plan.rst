Test plan
=========

Verification rests on one transaction-level reference model, written in C
from the interface specification and ITU-T H.264, and on a class-based
constrained-random testbench that drives every port of ``ez_cabac_top``.
The model generates random legal MB syntax, encodes and decodes slices,
checks records and keeps the context states after every MB. The testbench
models DRAM as an AXI4 slave with random latency, stalls the output ports
at random and compares every completion, memory write and ``m_axis`` packet
with the model. The hardest units (DMA, arithmetic encoder, packer, decoder
front end and decoder) and the scheduler have testbenches of their own.

Checks
------

- The decoder's records equal the model's, for model slices and for the
  libx264 streams in ``dv/tests/fixtures`` (``dec_dram``, ``dec_stream``,
  ``dec_fixtures``).
- Re-encoding decoded records reproduces the slice data bit for bit up to
  the stop bit (``reencode``, ``loopback``).
- Every slice the RTL encodes is wrapped with the model's SPS and PPS and
  decodes in ffmpeg with ``-err_detect explode`` (run by ``make test``).
  The slices of ``enc_inter`` with 16 references in a list are the
  exception and are compared with the model only. The wrapper makes frame_num
  reference pictures, and the four-bit frame_num cannot exceed
  num_ref_idx_active_minus1 of 15.
- The single-port RAM wrapper agrees with an array model in each of its flop
  and tile forms (``ram_sp_1``). The product builds no single-port RAM.
- Bound checkers assert handshakes, FIFOs, range bounds after every bin, one
  completion per picked job and the ring invariants in every run.
- The context banks agree with the model after every MB, in every top-level
  test (see Context agreement below).
- Throughput is counted at the ports and slice gaps at the coders, as the
  interface specification defines them (see Performance below).
- Every test runs from random initial state, resets in mid-traffic are in
  ``reset_mid`` and port use in the first cycle after reset in
  ``reg_access``.
- A test fails when it completes no job, or fewer jobs than it posted. Jobs
  cut by a reset need no completion.
- The est_bits of every CABAC encode completion equals the model's estimate,
  and lies within 2% of the slice data of the NAL unit written, counted by
  the scoreboard from the first bit after the slice header through the
  rbsp_stop_one_bit once emulation prevention is removed. A slice under
  1,024 bits only reports its error.

Context agreement
-----------------

A checker in the testbench reads the context banks through the probe points
of the architecture note and compares them with the model's states for the
job:

- the decode bank in the cycle after each handshake of the decode neighbor
  store's update, against the model's decode after that MB,
- the decode bank in the first cycle after ``dec_init_busy`` falls, against
  the initialized states,
- the snapshot bank in the cycle after it takes an initialized bank and in
  the cycle after each ``snap_take``, against the model's encode,
- in ``loopback``, the decode bank after each MB against the encode bank
  seen after the same MB of the slice that the RTL encoded.

Two groups of contexts are masked, and every other context is compared:

- ctxIdx 276, the end_of_slice_flag context, which the standard fixes at
  pStateIdx 63 and which never changes,
- ctxIdx 11 to 59 in I slices, which the standard gives no initial values
  for I slices and which no I-slice syntax element uses.

Jobs on one engine run in arbiter order, so the checker narrows the jobs
that a run of banks can belong to at every bank and, once a bank of the run
has matched, reports the first differing context of the job it was
matching. A run that matches no job the scoreboard waits for (a job made
without the model, or one failing before its first MB) is not judged. An
encode job aborted after it started but before its first MB still takes its
initialized bank, which matches every waiting job with the same init inputs,
so a run closes a job only once it has taken an MB snapshot. A job
that completes OK with no bank matched fails the test, so a lost probe or a
wrong first bank cannot pass unseen.

A run that ends before the last MB of every job it still matches (a job
aborted inside its slice) is not given to the first of them in queue order,
because another job with the same first MBs may still be waiting to run.
The run is held until a completion decides it: the job that completes with
as many MBs as the run took MB snapshots owns it and is closed. The other
jobs stay open for runs of their own. ``track_cut`` shows the difference.

Performance
-----------

The testbench counts throughput at the ports, with the memory model, the
``s_axis`` driver and the ``m_axis`` sink noting the time of each beat they
exchange, and takes bins from the model. It counts the slice gap with
``ez_bin_probe``, a probe bound into each coder at the handshakes of the
architecture note. The probe opens a run at each job start and notes the
time of the first and last bin or element of the run. The runs that coded
anything are given, in time order, to the engine's jobs that completed OK,
taken in the order of their first output beat. A run that lies outside its
job's first input beat and last output beat, or a count of runs that
differs from the count of jobs, fails the test. The design's own counters
are never read. The
throughput tests run slices of at least 40 MBs with 10% random stall on
``m_axis`` and on W, on two queues in turn so that every hand-over is also
a gap between streams. ``perf_enc`` and ``perf_dec`` measure random
coefficient-heavy I slices at QP 12 to 22 and the I slices of the libx264
streams ``cabac_i_heavy_qp18`` and ``cabac_i_heavy_qp22``, and
``perf_enc_p`` and ``perf_dec_p`` measure P slices and the P slices of
``cabac_p_heavy_qp18``. The encode tests code the records that the RTL
decoded from those slices, and use the model's records for a slice that the
RTL does not decode. ``dec_inter`` with ``+ERRORS`` measures the encoder
beside damaged decode slices.

A test prints the lowest figure of any slice and the figure of each
back-to-back run, and fails below 2.0 bins per cycle (encode), 1.4
(decode) or above 100 cycles of gap. It also fails when the windows of a
run do not add up to the run's cycles from its first input beat to its last
output beat, so that no cycle is counted twice or dropped.

``gap`` runs 6-MB slices in four rounds, with every job posted before the
first slice starts: CABAC on four live queues per engine, CAVLC on two,
records from ``s_axis`` with CABAC and CAVLC slices in turn, and two batch
queues per engine beside an enabled, empty live queue. Reads take 40 to 60
cycles, or exactly the value of ``+READ_LATENCY`` (128 in the list), which
the throughput tests also take. The decoded records go to ``m_axis``, or to
memory with ``+DEC_MEMORY``. The gap and throughput tests print a ``GAP``
line for every gap, with the first output time, and a ``PORTS`` line with
the next slice's first input beat, first AW and first and last output beat
after the last output beat of the slice before.

``dec_ring_gap`` runs decode P slices of 3 to 6 MBs on four live queues in
turn. Every slice starts with a skipped MB and ends with a large I_16x16 MB
(every block of the chroma format coded in full, 80 record beats in 4:2:0)
and then a skipped MB, so that the next slice reaches the record emitter
while the large MB still drains. The records go to ``m_axis`` with 10%
random stall. A second probe, ``ez_rec_probe``, is bound into the record
emitter at its record input from the decoder and notes each cycle with a
beat offered and not taken, and each MB header beat taken. For every slice
that follows a slice of another queue, the gap from the last bin of the
slice before to its own first bin, plus the stall cycles from that first bin
to the first MB header taken, must be at most 100 cycles. Seed 501 runs
8-bit 4:2:0, seeds 502 and 503 the same slices in 4:2:2 and 4:4:4, and seed
504 CAVLC, whose probe counts record beats, so its gap already holds the
first MB's stall. On seed 501 the two-slot emitter gave a 45-cycle gap and up
to 32 stall cycles (77 in all), and the ring emitter the same gap and no
stall.

Estimates
---------

``make test`` reports three figures of the estimate, each the largest of all
tests:

.. list-table::
   :header-rows: 1

   * - Figure
     - Slices
   * - ``est_error_pct_max_ip_qp22``
     - I and P slices at QP 22 and below, of 1,024 bits or more, random
       slices and re-encoded libx264 slices alike. The slice is printed
   * - ``est_error_pct_max``
     - Every slice of 1,024 bits or more
   * - ``est_error_pct_max_small_slices``
     - Slices under 1,024 bits. The slice is printed

Jobs that the model does not generate (the plain I_16x16 slices of
``selfloop``) are priced by running the model on their records when they
complete.

The rate estimator's own testbench drives its tap port and compares the
46-bit estimate at each job's end with a sum kept in the testbench, priced
from the cost formula of the interface specification and the state of each
tapped bin. ``rate_1`` and ``rate_2`` run random jobs and two long ones just
past 2^32. ``rate_wide_1`` runs two long jobs of mostly heavy taps (two LPS
bins of states 48 to 62, a raw beat, 31 bypass bins and two flushes) mixed
with taps drawn at random. They end with est_bits[45:32] at 0xAA and 0x155,
so every bit from 32 to 40 is compared both set and clear, and every carry
into them has been taken. A short job after each checks that the next job
starts from zero. The two jobs hold about 58 million taps, a length chosen
so that the Verilator coverage build runs them within a few minutes. The
specification's bound for a slice of 2^18 MBs, about 9.46 * 10^12, sets
bit 43, and no test sets bits 41 to 45.

Rate queries
------------

``rate_query`` drives a query on all 16 lanes in every cycle, with ctxIdx
drawn from 0 to 511 so that 276 and 460 to 511 appear in nearly every query,
and checks every response against the model. It starts with idle cycles
between queries to check the reset contents and the three-cycle response
in every cycle, then runs ten encode slices of I, P and B type on two queues
(one failing with ENC_RECORD, one with ENC_OVERFLOW) beside decode jobs.
A response tagged (queue ``q``, MB ``m``) is priced from the model's states
of that slice before MB ``m``, and the tags must walk the reset tag, then
every MB of every slice in order, the jobs of each queue in posting order.
Each slice of a queue starts at a new MB, so that consecutive snapshots
always differ in their tag. ctxIdx 11 to 59 of I slices are not compared,
since the standard gives them no initial values for I slices.

``rate_query_444`` is ``rate_query`` with ctxIdx drawn from 0 to 1023, most
of them from 460 to 1023, the Cb and Cr sets of 4:4:4 and the 8x8
coded_block_flag. Every ctxIdx except 276 is priced from the model's state.
The test fails at once when the port's lanes are narrower than 10 bits. With
``+CHROMA=3`` (seed 532) the encode slices are 4:4:4, so that those states
move from MB to MB.

Scheduling
----------

The scheduling tests time each job at the ports, by the first AR of its
input (the pick) or the first AW of its output (the start on the engine),
and run on both engines.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``qos_weights_enc``, ``qos_weights_dec``
     - Three always-ready batch queues of weights 1, 2 and 4 get turns of
       exactly their weight in ascending queue order over six rounds. Weight
       1 is then written as 4 while its queue holds a turn. That turn keeps
       one slice and every later turn of the queue lasts four
   * - ``qos_live_enc``, ``qos_live_dec``
     - A live job posted just after a batch slice starts, with the next batch
       job held as the lookahead, starts before any other batch slice, five
       times. The scoreboard checks that the replaced pick writes no
       completion
   * - ``qos_rr_enc``, ``qos_rr_dec``
     - Three always-ready live queues of different weights take one slice
       each in turn

Register, record and descriptor rules
-------------------------------------

These tests take the outcome of each case from the interface specification
and check the model against it, and the scoreboard then checks the RTL
against the model. A good job follows every refused or failing job on its
queue and must complete within the cycle limit of ``wait_done``, so a hung
engine fails the test by the cycle count.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``ring_resize``
     - An encode queue (7) and a decode queue (12) run 12 one-MB jobs in
       16-entry rings, are disabled, given 4-entry rings, DESC_TAIL 0 and
       CPL_HEAD 0, and enabled with nothing posted. For 4,000 cycles no job
       of either queue may run or be held as the lookahead, and then
       DESC_HEAD, DESC_TAIL, CPL_TAIL and CPL_HEAD must read 0. Two laps of
       jobs must complete in the new rings, and size writes to the enabled
       queue must change neither the size nor the indices. A monitor on
       ``m_axi`` fails the test on any ID 0 read or write inside the old
       ring's span but past the new ring's end
   * - ``cpl_move_owed``
     - A DRAM-fed encode or decode queue with 16-entry rings completes 1 to 6
       one- or two-MB jobs. The memory holds the write response of the next
       job's completion record while the host disables the queue and moves
       its completion ring, to a new 4-entry ring (CPL_BASE and CPL_SIZE) or
       to a new 16-entry ring (CPL_BASE alone, both halves written at once).
       After the response returns, CPL_TAIL must read 1 or n+1 with the
       scoreboard's record in slot 0 or n of the new ring and IRQ_STATUS set
       once. Later jobs must fill the
       following slots in order, and CPL_TAIL must never count a slot that
       holds no record
   * - ``ring_move_probe``
     - Holds a completion record's write response, a data write response or
       a head descriptor read at ``m_axi`` while the host moves or resizes the
       completion or descriptor ring, moves another queue's ring, or turns
       the queue to the other direction. Each seed runs one of seven cases
       (two records held, another queue's record held, an error on the held
       write, two moves, a held head fetch, a direction change, a held data
       write) on an encode or decode queue, with or without a size write.
       Owed records must be counted once each, in order, at their slots of
       the ring at CPL_BASE and only after an OKAY response there, a
       discarded error response must leave IRQ_STATUS and ERR clear, only
       descriptors of the new ring may run, and a turned queue's input must
       not be read before the held record's response
   * - ``ring_move_held_pair``
     - Runs the first case of ``ring_move_probe`` (two records of one queue
       held) on an encode queue with a size write and on a decode queue with
       the base moved alone
   * - ``cpl_base_halves``
     - A DRAM-fed encode or decode queue completes 1 to 6 jobs, and the host
       moves its completion ring to a base with another high half by writing
       CPL_BASE_LO, waiting 200 to 1,000 cycles and writing CPL_BASE_HI, in
       three cases: the next record's write response held until after the
       CPL_BASE_LO write, the same followed by a CPL_SIZE write, and the job
       still running at the CPL_BASE_LO write. No write may land in the ring
       that the old high half and the new low half would form. The owed
       completion must be counted in the old ring at its slot or in the new
       ring at CPL_TAIL, both base registers must read back what was written
       to them, and later jobs must follow in the new ring
   * - ``enc_missing_8x8``
     - The first job after reset is a CABAC B slice record in 4:2:0
       (B_L1_16x16, transform_size_8x8_flag, coded_block_pattern 40, chroma
       DC and AC blocks, no luma block), which must end with ENC_RECORD,
       err_mb 0 and mb_count 0. Records of random slice types with one luma
       8x8 block missing must end the same way. In 4:4:4 a missing luma, Cb
       or Cr 8x8 block and in CAVLC a missing luma block are legal and the
       job runs OK. Records come from ``s_axis``, or from memory with
       ``+DRAM``, and each of the eight seeds starts the design from its own
       random register state
   * - ``rate_first_mb``
     - ``rate_query`` over nine CABAC encode slices from first_mb_in_slice
       1, progressive, field and MBAFF, of types I, P and B. The tag of the
       initialized bank must be the slice's first MB (MB 2 in an MBAFF
       frame), and the tag of each MB snapshot the MB after it
   * - ``desc_init_idc``
     - CABAC P and B descriptors with cabac_init_idc 3, on stream-fed and
       DRAM-fed encode and decode queues, complete with DESC_ERR and
       mb_count 0. No burst may touch their buffers, their output buffers
       must keep their fill and a decode job must send no ``m_axis`` packet.
       The same value in CABAC I slices and in CAVLC P and B slices is
       ignored and those jobs run OK

Bound checkers on legal input
-----------------------------

Each of these runs a case in which a bound checker once stated a rule
that the design need not hold, while the ports were right. The checker must
stay quiet and the ports must match the model.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``chk_cavlc_abort``
     - A DRAM-fed 16-MB CABAC I slice runs while a stream-fed 6-MB CAVLC job
       waits as the lookahead and its queue is aborted, three times. The
       aborted job's first record beat passes in the cycle of the job's
       start, which ``ez_cavlc_enc_chk`` must count for the new job
   * - ``chk_pcm_short``
     - Twelve CABAC I slices of 2 to 8 MBs whose last I_PCM record is cut
       end as ENC_SHORT, each followed by a good job on the same queue whose
       estimate must equal the model's. The encoder's done of a failed job
       can reach the rate estimator with bins still being priced, so
       ``ez_rate_end_chk`` holds the drain rule only for jobs with no error
   * - ``axis_in_order_resend``
     - A 28-beat packet is cut after 12 beats by an abort and purged, and
       the same packet is sent again after the queue is enabled.
       ``ez_axis_in_order_chk`` follows the beats that the buffer discards
   * - ``sched_order_direction``
     - A queue holding a lookahead job is turned from encode to decode and
       back. The held job runs on the engine that picked it, and
       ``ez_sched_order_chk`` judges each hand-over by the queue's direction
       at the pick
   * - ``nbr_store_last_rows``
     - Slices of 1 to 6 MBs at the end of a 511 x 513-MB picture and the
       last two pairs of a 140 x 1,872-MB MBAFF frame, where the row sums
       of ``ez_nbr_store_chk`` must not wrap

Cover points
------------

The cover points below are ``cover property`` statements in
``rtl/chk/ez_cabac_top_cover.sv``. ``make coverage`` reports how many the
test lists reach, beside line and branch coverage. Three of them have a
top-level test of their own. ``long_outstanding`` codes slices of dense 8x8
blocks whose level signs and suffixes the model steers, drawing seeds until
the model holds a run of more than 64 outstanding bits. ``cut_running``
disables a stream queue while its running job reads a slow packet.
``dec_alignment`` clears a cabac_alignment_one_bit of decode slices.

``make coverage`` runs only the tests of ``dv/coverage_tests.txt``, which
``dv/scripts/coverage_tests.py`` makes from the per-test data of a full run.
It picks them by greedy set cover, weighted by each test's run time, until
they reach every line, branch and cover point that all tests together reach,
and it always keeps a test with no data, such as one added since that run.
``make coverage COVERAGE_FULL=1`` runs every test, and its output folder
remakes the list. The list was made from a full run of the 4:2:2 and 4:4:4
RTL, with the data of the tests that run lacked (``hi_wide``,
``loopback_400``, ``loopback_420`` and the scheduler's unit runs) added from
a run of their own. It holds 60 of the 224 tests of that run, whose runs
take about a sixth of the full set's time. The 24 tests added since are not
in it until the list is made again, and neither is ``ram_sp_1``, so line
coverage counts the single-port RAM wrapper only in the 130 x 512 form that
``common_sva_1`` builds.

A line or branch that no test can reach is waived in
``dv/coverage_waivers.txt`` with its reason. ``make coverage`` fails on a
waiver that matches no point or whose point a test reached, so a waiver
cannot outlive the code it names. Note that the top-level runs start every
register at a random value, so a branch taken only before the first reset
edge counts as reached (the parser's default state item is one).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Meaning
   * - ``pcm_samples_coded``
     - I_PCM samples pass the arithmetic encoder
   * - ``two_regular_bins_and_bypass``
     - A bundle with two regular bins and a bypass group
   * - ``sixteen_bypass_bins``
     - A bundle with a full bypass group
   * - ``failed_job_ended``
     - A failed encode job ends without a flush
   * - ``outstanding_run_over_64_bits``
     - An outstanding-bit run of more than 64 bits
   * - ``encode_overflow``, ``encode_record_error``, ``encode_aborted``
     - Encode completions with these statuses
   * - ``stream_packet_cut``
     - The port filter cuts a packet and writes its end marker
   * - ``decode_syntax_error``, ``decode_truncated``, ``decode_aborted``
     - Decode completions with these statuses
   * - ``trailer_held_by_sink``
     - The slice trailer waits on a stalled ``m_axis``
   * - ``both_paths_busy``
     - Encode and decode move data in the same cycle
   * - ``descriptor_error_completed``, ``bus_error_completed``
     - Completions written for these statuses
   * - ``eight_reads_in_flight``, ``eight_writes_in_flight``
     - At least 8 AXI bursts in flight
   * - ``interrupt_raised``
     - The interrupt line is asserted
   * - ``rate_query_all_lanes_priced``
     - A query whose 16 lanes all name a priced ctxIdx, answered three cycles
       later with a nonzero cost in every lane (``rate_query``)
   * - ``rate_snapshots_back_to_back``
     - Answers in consecutive cycles carry different snapshot tags
       (``rate_query``)
   * - ``weight_changed_under_traffic``
     - A CFG write changes a queue's weight while bursts are in flight or a
       coder is busy (``qos_weights_enc``)
   * - ``left_case``, ``above_case``, ``own_top_case``
     - Each case of the current interpretation, the neighbor pair's flag and
       top or bottom MB in an MBAFF response, at each neighbor store
   * - ``inferred_from_left``, ``inferred_from_above``, ``inferred_by_default``
     - A request for the inferred flag, taken from each source
   * - ``coded_flag_not_inferred``
     - A pair whose flag differs from its inferred flag
   * - ``mbaff_one_mb_wide``, ``mbaff_two_mbs_wide``, ``mbaff_512_mbs_wide``
     - MBAFF slices in pictures of these widths
   * - ``mvd_halved_from_saturation``
     - A field MB whose frame neighbor's vertical absMvdComp is halved to 63

The testbench samples covergroups of its own. The scoreboard has the model
walk again the records that the RTL coded or decoded and that matched the
model, and for CAVLC slices code them, and samples ``syntax_cg`` with each
syntax item found, crossed with the direction (encoded, decoded). A decode
failure of a P or B slice whose status and err_mb matched the model samples
``decode_error_cg``. The replacement tests sample ``replace_cg`` when a live
job ran next while a batch job whose input was read during the slice before
it ran later. The early init tests sample ``init_path_cg`` with each case
that a round reached. For 4:2:2 and 4:4:4 CAVLC slices the scoreboard also
reads the model's case counts after it codes the records, and samples
``nc_edge_cg``, ``dc422_cg``, ``level_cg`` and ``range_end_cg`` with each
case found.

.. list-table::
   :header-rows: 1

   * - Bins
     - Meaning
     - Tests
   * - ``p_mb_type``, ``b_mb_type``
     - Every inter mb_type of P (0 to 4) and B (0 to 22) slices. P_8x8ref0
       is coded by CAVLC only
     - ``dec_inter``, ``enc_inter``, ``cavlc_dec``, ``cavlc_enc`` (P_8x8ref0)
   * - ``p_sub_mb_type``, ``b_sub_mb_type``
     - Every sub_mb_type of P (0 to 3) and B (0 to 12) slices
     - ``dec_inter``, ``enc_inter``
   * - ``one_reference``, ``ref_idx_1_of_2``, ``ref_idx_nonzero_of_16``,
       ``ref_idx_15_of_16``
     - Partitions of a list with one reference, ref_idx 1 of two, a nonzero
       ref_idx and ref_idx 15 of sixteen
     - ``dec_inter``, ``enc_inter``
   * - ``mvd_suffix_past_1024``
     - An mvd component of magnitude 1,033 or more, whose UEG3 suffix codes
       a value past 2^10
     - ``dec_inter``, ``enc_inter``, ``cavlc_dec``, ``cavlc_enc``
   * - ``coeff_token_nc``
     - coeff_token of nC 0 to 1, 2 to 3, 4 to 7, 8 and up, and chroma DC
     - ``cavlc_enc``, ``cavlc_dec``, ``cavlc_corners``
   * - ``nc_unavailable_neighbor``, ``nc_skipped_neighbor``,
       ``nc_pcm_neighbor``
     - nC of a block with a neighbor outside the slice, a skipped neighbor MB
       and an I_PCM neighbor MB
     - ``cavlc_corners``, ``cavlc_enc``, ``cavlc_dec``
   * - ``level_prefix_15``, ``level_prefix_16``
     - level_prefix escapes of 15 and of 16 and up
     - ``cavlc_corners``, ``cavlc_enc``, ``cavlc_dec``
   * - ``trailing_one_negative``, ``trailing_one_positive``
     - Both trailing_ones_sign_flag values
     - ``cavlc_enc``, ``cavlc_dec``
   * - ``chroma_dc_total_zeros``
     - total_zeros 0 to 3 of a chroma DC block
     - ``cavlc_enc``, ``cavlc_dec``
   * - ``decode_error_cg``
     - DEC_SYNTAX, DEC_TRUNC, DEC_OVERRUN, DEC_OUT_OVERFLOW, DEC_START_CODE
       and DEC_NAL_HDR, each in P and B slices, with err_mb checked
     - ``dec_inter +ERRORS``
   * - ``replace_cg``
     - A replaced lookahead job on each engine
     - Not reached. In ``replace_points``, ``replace_wait``,
       ``replace_refill`` and ``replace_ring`` the replaced job's input is
       first read after the live job's first bin, so no replaced pick's read
       is seen at the port. A round whose running slice's input fits the read
       client's buffer is still needed
   * - ``format_cg``
     - Every ChromaArrayType crossed with the direction and the entropy
       coder, every ChromaArrayType with luma depths of 8, 9 to 10, 11 to 12
       and 13 to 14 bits, and narrow and wide records in I, P and B slices
       of each direction
     - ``enc_422``, ``enc_444``, ``dec_422``, ``dec_444``,
       ``loopback_422``, ``loopback_444``, ``loopback_400``,
       ``loopback_420``, ``dec_fixtures_hi``, and the 4:2:0 and 4:0:0
       tests
   * - ``desc_refusal_cg``
     - DESC_ERR for a depth above 14 and for SliceQPY below -QpBdOffsetY or
       above 51, on each engine
     - ``desc_hi``
   * - ``nc_edge_cg``
     - coeff_token of a 4:4:4 Cb and Cr block, 4x4 and Intra16x16 AC, in
       each nC range (0 to 1, 2 to 3, 4 to 7, 8 and up) with a neighbor in
       another MB of the same kind, an unavailable neighbor, a frame MB
       beside a field MB and a field MB beside a frame MB
     - ``cavlc_hi_nc``
   * - ``dc422_cg``
     - 4:2:2 chroma DC blocks of every TotalCoeff from 0 to 8, with every
       total_zeros it allows and every TrailingOnes count
     - ``cavlc_hi_dc422``
   * - ``level_cg``
     - level_prefix from 14 to the longest of the depth (19 at 8 bits, 21
       at 10 and 25 at 14) at every suffixLength from 0 to 6, for luma and
       for chroma blocks at 8, 10 and 14 bits
     - ``cavlc_hi_levels``
   * - ``range_end_cg``
     - mb_qp_delta at both ends of its range, and luma and chroma PCM
       samples of 0 and 2^BitDepth - 1, in 4:2:2 and 4:4:4 at 8, 10 and 14
       bits
     - ``cavlc_hi_ends``
   * - ``init_path_cg``
     - A bank loaded early and loaded again for a live job that differs in
       cabac_init_idc, SliceQPY or the slice type, kept for one with the
       same inputs, a CAVLC job taken after an early init, a lookahead job
       aborted after its init, an abort and a record error after a slice's
       last MB, and a job cut inside its slice ahead of a job with the same first MBs
     - ``init_reload_idc``, ``init_reload_qp``, ``init_reload_type``,
       ``init_reuse``, ``init_cavlc``, ``init_abort``, ``end_abort``,
       ``end_error``, ``track_cut``

P and B slice decode
--------------------

- ``dec_inter`` decodes random legal P and B slices (1 to 16 references per
  list, 4:2:0 and 4:0:0, to memory and to ``m_axis``) until every MB type,
  sub-MB type, skip and inter 8x8 transform has appeared, and compares the
  records with the model. With ``+ERRORS`` it damages mb_type and mvd bins,
  cuts slices inside an MB and codes MBs past the picture, beside 44-MB
  encode jobs, adds broken start codes and NAL header bytes, a short
  out_cap and a P slice that fails with DEC_SYNTAX, and checks status and
  err_mb against the model's decode of the same bytes.
- ``enc_inter`` encodes random P and B slices, then B-heavy slices with 16
  references in a list. ``cabac_cavlc_records`` sends records that only
  CAVLC can code (P_8x8ref0, and an 8x8 transform MB with a luma CBP bit and
  no category 5 block for it) to CABAC encode jobs, which must end with
  ENC_RECORD at that MB.
- ``dec_fixtures_inter`` decodes the P and B slices of the libx264 streams
  (B pyramids, temporal and spatial direct, weighted prediction, several
  references, the 8x8 transform, pictures 8,192 pixels wide) and re-encodes
  them bit for bit.
- The decoder's own testbench runs random P and B slices (``dec_pb_1``,
  ``dec_pb_2``) and damaged ones (``dec_pb_errors``), and compares the
  decode bank with the model after every MB.

Interlaced coding
-----------------

- ``model_interlaced`` checks the model's field and MBAFF coding both ways
  in CABAC and CAVLC, with the contexts compared after every MB, runs its
  directed error cases (every interlaced DESC_ERR and ENC_RECORD rule, a
  decoded ref_idx above the MB's range, CAVLC data that ends after a top
  MB, and a held skipped top dropped when its bottom MB fails), has ffmpeg
  decode random field and MBAFF slices, single-reference field P and B
  slices and 8,192-pixel MBAFF frames whose pairs alternate, and decodes
  the libx264 MBAFF streams and re-encodes them bit for bit.
- ``nbr_mbaff_1`` and ``nbr_mbaff_2`` check every response of the neighbor
  store against the testbench's own table of neighbor locations in MBAFF
  frames (ITU-T Rec. H.264, Table 6-4), for pictures 1, 2, 3, 5 and 512 MBs
  wide, slices from the left edge and mid-row, random pair flags and edges,
  both interpretations of an MB and random stalls, with progressive slices
  between them.
- ``nbr_mbaff_sva_1`` and ``nbr_store_sva_1`` bind the concurrent twin of
  the neighbor store proof (``formal/ez_nbr_store_sva.sv``): one response
  per request within 3 cycles of the last update below it, and the line
  buffer read and written once per pair (once per MB in progressive slices)
  at its column.
- ``dec_rec_sva_1`` binds the concurrent twin of the record emitter proof
  (``formal/ez_dec_rec_sva.sv``) in the decode engine testbench on field and
  MBAFF slices: every beat sent in release order with its data in full, a
  held skipped top MB sent only after its bottom MB's header and never after
  a drop, overflow at the MB that does not fit (the held top MB when there is
  one) and the trailer and done with the MBs and bytes sent.
- ``il_random``, ``il_single_ref``, ``il_wide`` and ``il_narrow`` code MBAFF
  and field slices (I, P and B, CABAC and CAVLC) on both paths. The RTL's
  bitstream is decoded by the RTL with the banks compared after every MB,
  and the records are encoded again, which must give the same bits.
  ``il_single_ref`` codes field slices with one reference, ``il_wide`` an
  MBAFF picture 512 MBs wide whose pairs alternate down each column, and
  ``il_narrow`` pictures one and two MBs wide.
- ``il_enc_errors`` and ``il_dec_errors`` run each error of the interlaced
  rules and the interlaced DESC_ERR cases on one path while the other codes
  heavy slices at its throughput target. ``il_interleave`` interleaves
  progressive, MBAFF and field slices of different queues, all CABAC and
  then all CAVLC, and holds the gap to 100 cycles. ``il_perf_enc`` and
  ``il_perf_dec`` measure heavy MBAFF and field I and P slices at QP 22 and
  below, and ``il_fixtures`` decodes and re-encodes the libx264 MBAFF
  slices.
- ``il_reset`` resets the design five times per seed, in random order, where
  interlaced state lives. Two resets fall on the encode path after the top
  MB's record of an MBAFF pair was taken on ``s_axis`` and before the
  bottom's first beat, in CABAC and in CAVLC. The packet then waits up to
  the reset, for no cycle, a random count or until the coder is quiet. Two
  fall on the decode path while a skipped top MB's record is held. In CAVLC
  the decoder has handed on the top's header beat but not the bottom's, and
  in CABAC the arithmetic decoder has taken 3 to 5 requests after the top
  MB's neighbor update, with at least 24 bins left in the bottom MB. The
  fifth falls inside a field picture slice at a random ``m_axis`` beat. The
  other path codes a heavy progressive, MBAFF or field slice with no stall
  at the time, and the test fails if it was idle for more than 200 cycles.
  After each reset the register port and ``s_axis`` are used in the first
  cycle, no burst or ``m_axis`` beat may come before new jobs are posted,
  and writes to any buffer of the cut traffic and ``m_axis`` beats of its
  queues fail the test. Six progressive, MBAFF and field slices then run on
  each path, to memory and to the streams, with the model and ffmpeg
  checks.
- ``il_cavlc_perf`` counts coefficients per cycle on the same kind of
  slices in CAVLC, as ``cavlc_perf`` counts them, with 10% stall on
  ``m_axis`` and W. CAVLC has no rate target, so the rates are reported and
  not judged, while records, bitstreams and est_bits are compared with the
  model. It then interleaves CABAC progressive slices with CAVLC MBAFF and
  field slices of other queues on both paths, so that every hand-over
  changes both the entropy mode and the picture structure, and holds the
  gap to 100 cycles.
- ``il_enc_errors_sva`` runs ``il_enc_errors`` at seed 306 with the
  concurrent twin of the record reader proof (``formal/ez_enc_rec_sva.sv``)
  bound.
- The units' own testbenches take field and MBAFF slices from the model:
  the binarizer's (``encbin``) with the standard's neighbor locations in its
  case generator, the record reader's (in ``encbin``) with 21 directed jobs
  and random slices changed at one place, ``dec_il_1`` and ``dec_il_2`` with
  held tops, skipped pairs, truncation, ref_idx above range and MBAFF P
  slices cut inside a pair after a skipped top,
  ``cavlc_enc_1/2`` with one slice in three a field picture (up to 32
  references) and one in three an MBAFF frame with skipped pairs and streams
  cut after a top MB, and ``cavlc_dec_1/2`` with damaged, cut and killed
  interlaced slices. ``cavlc_dec_x264`` decodes the libx264 CAVLC MBAFF
  streams. The scheduler's testbench refuses the interlaced descriptor
  cases and runs legal field and MBAFF descriptors.

Field parity and ref_idx 31 are not visible at the top's ports or the
neighbor stores, so the tests count them themselves and print the counts.
The tests walk the records by MB header, and a header must carry the MB tag
and the address of the next MB, because PCM, MVD and level beats carry no
tag and can read as one. ref_idx 31 is then read only from the inter beat
after the header of an inter MB, and a slice whose header count differs
from its MB count fails the test. ``il_random`` fails unless it codes both
field parities and ref_idx 31, which seeds 301 and 302 code 12 and 6 times.

``il_rules`` gives every interlaced rule of the interface specification a
directed case of its own, in CABAC and in CAVLC, with the other path coding
heavy slices at its throughput target. For each case the test states the
outcome that the specification gives (status, err_mb and mb_count, and for
a decode the trailer and the records of exactly the MBs below err_mb,
compared beat for beat with the source records) and checks the model
against it. The scoreboard then checks the RTL against the model. A legal
slice follows every case on the same queue, and every other encode case is
fed from ``s_axis``. ``il_rules_faults`` runs on their own the cases that
the RTL fails (see the known issues). The cases are:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Case
     - Outcome
   * - Descriptor flaws of ``il_enc_errors`` in both entropy modes, an MBAFF
       picture size that is no multiple of its width, and
       num_ref_idx_l0_active_minus1 or num_ref_idx_l1_active_minus1 of 16 in
       an MBAFF and a progressive frame, on both paths
     - DESC_ERR
   * - Field B slices with 32 references in each list, on both paths
     - OK
   * - mb_field_decoding_flag set on one MB of a field picture and of a
       progressive frame
     - ENC_RECORD at that MB
   * - The flag changed on the skipped top of a coded bottom MB, and on the
       skipped bottom of a coded top MB
     - ENC_RECORD at the bottom MB
   * - A skipped pair given the flag that is not inferred, where the inferred
       flag comes from the left pair (the pair above holding the other value),
       from the pair above, or from neither (a slice starting mid-row)
     - ENC_RECORD at the bottom MB
   * - One ref_idx above the MB's range by one: an MBAFF frame MB, an MBAFF
       field MB (list 0 and list 1) and a field picture MB
     - ENC_RECORD at that MB
   * - A ref_idx of 1 or 2 where the syntax codes none or only 0 to 1 (one
       reference): an MBAFF frame MB (list 0 and list 1), an MBAFF field MB
       and a field picture MB
     - OK with the bits of ref_idx 0, or ENC_RECORD at the field MB
   * - (``il_rules_faults``) ref_idx_l0 1 in a CABAC MBAFF frame MB with one
       reference, beside a field MB that codes its ref_idx_l0
     - OK with the bits of ref_idx 0
   * - A bottom MB after a skipped top with an mb_type out of range, or with
       the slice's records ending inside it, and the existing changes of
       ``il_enc_errors`` (pair flags, skipped pairs, ref_idx, records ending
       after a top MB)
     - ENC_RECORD, or ENC_SHORT, with the skipped top counted
   * - MBAFF records out of order: the first at first_mb_in_slice instead of
       twice it, a bottom MB with its top's address, a pair left out, and a
       record at pic_size_in_mbs in a field picture and in an MBAFF frame
     - ENC_RECORD at the address expected
   * - A decoded ref_idx above the MB's range by one, in an MBAFF frame MB, an
       MBAFF field MB and a field picture MB, after an earlier MB at the top
       of its range
     - DEC_SYNTAX at that MB
   * - The same in a bottom MB after a skipped top
     - DEC_SYNTAX at the top MB, whose held record is dropped
   * - A skipped top whose pair's coded flag is not the inferred one
     - OK, the held record carries the coded flag
   * - The NAL unit cut in the last pair's bottom MB after a skipped top, after
       a coded top, and in the last MB of a field picture
     - DEC_TRUNC at the top MB, at the bottom MB, and at PicSizeInMbs - 1
   * - A slice decoded with one MB row fewer (field) or one pair row fewer
       (MBAFF): a skip run across the new end, also after a held top, and a
       coded last MB
     - DEC_OVERRUN at the new pic_size_in_mbs
   * - CAVLC slice data ending after a skipped top (the last mb_skip_run one
       shorter) and after a coded top
     - DEC_SYNTAX at the top MB and at the bottom MB
   * - Records to memory whose out_cap ends at a pair with a skipped top and a
       coded bottom MB, with no room for the top record, and with room for
       it but not for the bottom's
     - DEC_OUT_OVERFLOW at the top MB, whose held record is dropped

Uncoded record fields
---------------------

The encoder must ignore every record field that the syntax does not code,
except mb_type and mb_qp_delta, whose ranges hold on every MB. The decoder
writes such fields as zero. ``enc_uncoded`` takes 48 random legal slices from
the model on each seed: progressive frames, MBAFF frames and field pictures,
I, P and B, CABAC and CAVLC. One slice in five is 4:0:0, half of them have one
reference per list, and I slices and one P or B slice in four carry I_PCM MBs.
Before the encode, every field and bit in the table below gets a random
nonzero value, with mb_type and mb_qp_delta within range on seeds 401 and 402.
The model codes the filled records and the clean ones, and both must give the
same NAL unit, est_bits and bins. The RTL must then give that NAL unit bit for
bit, status OK and the same est_bits. Its NAL unit is decoded by the model,
which must return the clean records, and by the RTL against the model. Every
other slice is fed from ``s_axis``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Filled where
   * - mb_type
     - Skipped MBs, within the slice type's range and never 4 in a CABAC P
       slice
   * - coded_block_pattern
     - Skipped MBs, I_16x16 and I_PCM (all six bits), and the chroma bits of
       every MB in 4:0:0
   * - mb_qp_delta
     - Skipped MBs, I_PCM, and MBs other than I_16x16 whose pattern is 0,
       from -26 to 25
   * - intra_chroma_pred_mode
     - Inter, skipped and I_PCM MBs, and every MB in 4:0:0
   * - pcm_alignment_bits
     - Every MB but I_PCM, and in I_PCM the bits past those the model
       writes, found by coding the slice with all seven bits clear and with
       all seven set
   * - Intra beat
     - Blocks 4 to 15 of I_NxN with transform_size_8x8_flag set, and
       rem_intra_pred_mode where prev_intra_pred_mode_flag is 1
   * - sub_mb_type
     - Every inter beat except P_8x8, P_8x8ref0 and B_8x8
   * - ref_idx_l0 and ref_idx_l1
     - Partitions past the MB type's count, lists that a partition does not
       predict, B_Direct_8x8 sub-MBs, P_8x8ref0, and a list with one
       reference outside the field MBs of an MBAFF frame (all five bits)
   * - MVD beats
     - The unused pairs of the last MVD beat
   * - Level beats
     - The unused lanes of the last level beat of a block

mb_addr, mb_skip_flag, mb_field_decoding_flag and the tags keep their values,
and so does transform_size_8x8_flag, because the record rules refuse it
where the syntax cannot code it and the model reads that as every MB that
does not code it. block_count, the significance maps and the PCM samples
frame the record. Bits that the record format does not name stay zero,
because the format does not say that the encoder ignores them.

The test prints how many fields of each kind it filled and fails if a kind
was never filled.

Seed 403 runs with ``+FILL_OUT_OF_RANGE``, which lets one of the two ranged
fields of each skipped MB break its range: mb_type above the slice type's
range, mb_type 4 (out of range only in CABAC P slices) or mb_qp_delta over the
whole field. Coded MBs that carry an mb_qp_delta they do not code take it over
the whole field. A slice with such a value is an invalid record. The test
finds its first MB that breaks either range and expects ENC_RECORD with err_mb
at that MB and mb_count the MBs before it. The model must give that outcome,
and the scoreboard then holds the RTL to the model. Valid slices of the seed
take the checks above. The test prints how many slices end first at each of
the four causes (mb_type above the range, mb_type 4, mb_qp_delta of a skipped
MB, of a coded MB), and on this seed it fails if a cause ends no slice, so an
encoder that ignores one of these ranges cannot pass. Seed 403 makes 16
invalid slices in the simulator, 3 to 7 per cause, and 15 under Verilator, 1
to 9 per cause.

For triage, ``+FILL_CLASS=n`` fills kind ``n`` of the printed list alone,
and ``+NO_FRAME_REF`` keeps the ref_idx of MBAFF frame MBs clean while
drawing the same slices.

CAVLC
-----

- ``model_cavlc`` checks the model's CAVLC coding both ways, re-encodes the
  libx264 CAVLC streams bit for bit and has ffmpeg decode random and corner
  slices that the model encodes.
- ``cavlc_enc`` and ``cavlc_dec`` code random I, P and B slices in 4:2:0
  and 4:0:0 and compare bits and records with the model, ``cavlc_fixtures``
  decodes and re-encodes the libx264 CAVLC streams, ``cavlc_loopback``
  decodes what the RTL encoded, ``cavlc_mixed`` interleaves CABAC and CAVLC
  jobs on both engines, ``cavlc_corners`` covers nC at slice and picture
  edges, escape codes, maximum trailing ones, skip runs across rows and
  I_PCM neighbors, and ``cavlc_errors`` damages and cuts slices while the
  encoder runs. ``cavlc_perf`` reports coefficients per cycle on the
  heavy libx264 slices, with one slice on the engine at a time. A slice's
  window runs from its first input beat to its trailer on ``m_axis``
  (decode) or its last byte written (encode), both counted, and the model
  counts its coefficients.
- The units' own testbenches (``cavlc_enc_1/2``, ``cavlc_dec_1/2``,
  ``cavlc_dec_x264``) compare against the model with random stall.

Scheduling
----------

``sched_deferred_abort`` aborts a batch lookahead job beside an enabled live
queue and checks that it completes ABORTED once, ahead of a live job posted
after the abort. Since the lookahead's input is read at its pick, the reads
made for it are reported and not judged.
The scheduler's own testbench covers the hand-over meeting a replacement,
weight writes in a turn and a replaced pick that began a turn. It also
sweeps an abort from the pick of a DRAM-fed job for an idle engine to past
the end of its load, on both engines. A load that sees the abort must make
no read and hand nothing over, the job must complete ABORTED, and the
queue's next job must run. The encode job's header is longer than the
cached 1,024 bits, so a job handed over without its tail stalls the test.
It also holds a completion's write response while the host moves the
completion ring, once with a CPL_SIZE write and once without, and checks
that the record is written again at its new slot, counted once, and
followed by the queue's next record in the slot after it. With a second
base whose high half differs, it writes CPL_BASE_LO and CPL_BASE_HI apart,
with the held response returned or the job ending between them, or still
held at the CPL_BASE_HI write, and checks every record write address against
the two whole bases. It runs a lookahead job picked before its queue is
disabled, turned to the other direction or given a descriptor ring of zeros,
and enabled again beside a live job, on both engines, and a stream-fed
lookahead job whose queue is made DRAM-fed in between. The job must run on
its old engine before the live job, and its input must be read once.

It also pins the cycles of the replacement and of the class:

- A live stream-fed queue whose packet reaches the head of the stream two
  cycles before the running job's done replaces the batch lookahead job. One
  whose packet reaches it a cycle before the done or in its cycle does not,
  and runs after the lookahead job. A live DRAM-fed queue eligible a cycle
  before the done still replaces. An abort of the lookahead job's queue is
  swept over the first cycle in which a stream-fed queue can replace, and
  wins there.
- A disabled live queue with a descriptor posted, enabled as batch by one
  CFG write, replaces nothing on either engine, and its own pick is then
  replaced by a live queue. Enabled as live, it replaces the lookahead job.
- While a live stream-fed queue has a descriptor posted, the packet of a
  batch stream-fed queue replaces the batch lookahead job. The live queue's
  disable is swept around that packet's arrival, and from the first cycle
  in which the queue is disabled the packet replaces nothing.
- A batch stream-fed queue whose packet is at the head of the stream beside
  a batch lookahead job is disabled and enabled again as live by two CFG
  writes, the second taking effect 2 to 5 cycles after the disable. The
  discarded packet must not replace the lookahead job, which runs once and
  in order, and the queue's job must run on its next packet. When the live
  queue's descriptor stays posted until the engine asks, the job of the batch
  stream-fed queue is handed over next as the live job. ``ez_sched_job_chk``
  judges that job by the class its queue had at the pick.

Each sweep fails unless the cycles where the requests meet are seen.

``abort_handover`` aborts a live DRAM-fed queue with three jobs posted, on
each engine, at every cycle from 8 before the running slice's last bin to 4
after the first bin of the queue's first job. This takes in the hand-over of that job
and the pick of the next one as the lookahead. The first job must end
ABORTED, the second ABORTED or run after the queue is enabled again, and the
third run then. Jobs posted after the abort on two other queues and on the
aborted queue must all complete within the cycle limit of ``wait_done``.

``abort_cached_head`` aborts a queue whose head descriptor the head cache
holds, rewrites that descriptor in memory and enables the queue again, on
each engine. In one round the queue is idle and its two-entry completion
ring holds an unread completion, so the head is cached but not picked. In
the other a long slice runs with the next job as the lookahead, so the head
cache holds the third job, and the abort ends the first two. The descriptor
read of the slot must have returned before the abort and the slot must be
read again after the enable. The stale job must read no input and write no
output, and the scoreboard holds the rewritten job, so a run of the stale
copy fails on its tag and data. The test stops with a fatal error unless
all four rounds show this.

``abort_load`` aborts a DRAM-fed queue at every cycle from 0 to 160 after the
DESC_TAIL write that posts its only job to an idle engine, with reads of 40
cycles. This takes in the job's pick and its descriptor load. It runs on the
encode engine with a 2,000-bit slice header and with a short one, and on the
decode engine. The job must complete once, as OK or ABORTED, and an ABORTED
job whose input was never read must write no output. Each pass must see a
job left in the ring by an early abort, a job ended after its input was
read, and a job aborted without a read after its descriptor came back. Jobs
posted after the abort on another queue and on the aborted queue, once
enabled again, must complete within 60,000 cycles, or ``wait_done`` stops
the test.

Replacement
-----------

The replacement tests run batch queues on one engine at a time, with an
enabled live queue of the same engine, and post live jobs while a batch
slice runs. The model decides every job's data and completion, and the
scoreboard checks one completion for every started job and none for a
replaced pick. The batch slices of a test code the same records, so one
slice run alone gives the time at which a later one ends. Each live post is
matched by the coder probes with the slice running at the post and the
slice that follows it. A live job posted at least a round trip (twice the
longest read plus 64 cycles) before the running slice's last bin must be
that next slice, and start within 100 cycles of that bin. One posted later
may follow one more slice. A ``REPLACE`` line reports each post.

.. list-table::
   :header-rows: 1

   * - Test
     - Live posts
   * - ``replace_points``
     - At 5%, 50% and 90% of a 24-MB heavy slice, one round trip before its
       last bin and 16 cycles before it
   * - ``replace_refill``
     - From 60 cycles before the running slice's last bin to 240 after it,
       with reads of 20 to 250 cycles. Each round is classed by whether the
       live descriptor came back before or after the batch queue's next
       descriptor read. The port cannot tell the pick's head-cache refill
       from the reload of a replaced slot, so the classes are reported and
       not judged, and the test does not show that both sides of the refill
       were reached
   * - ``replace_ring``
     - Four replacements in a row on a batch queue with a four-entry
       completion ring
   * - ``replace_abort``
     - The batch queue is aborted from 6 cycles before to 5 after the return
       of the live descriptor, then enabled again so that the jobs left in
       its ring run. Every job must complete once, as OK or ABORTED
   * - ``replace_wait``
     - At a random point of each of ten batch slices
   * - ``replace_full_ring``
     - Early in a batch slice whose lookahead job comes from the same
       four-entry ring, after the host has filled that ring (DESC_TAIL on the
       lookahead slot) or left one entry free, in turns. The lookahead job
       must run before the live job on a full ring and after it otherwise
   * - ``replace_abort_meet``
     - The batch lookahead job's queue is aborted at 40 offsets around the
       live DESC_TAIL write on each engine, and around the first ``s_axis``
       beat of a stream-fed live job on the encode engine. An early abort must
       end the job ABORTED and a late one find it back in the ring, both must
       be seen, and the live job must run next. The register port takes two
       writes at least two cycles apart, which is already after the
       replacement, so only the stream-fed pass reaches the cycle in which
       abort and replacement meet
   * - ``lookahead_disable``
     - The batch queue is disabled after its lookahead job's input read has
       started, then turned to the other direction with two jobs posted, or
       given a new descriptor ring of zeros with one job posted, and enabled
       again, before the live job is posted, with encode or decode as the old
       direction. The lookahead job must complete on its old engine as the
       job it was picked as, with the model's output, before the jobs posted
       after the disable and before the live job, whose first bin must follow
       the lookahead slice's last bin within 100 cycles
   * - ``class_enable``
     - A batch queue with an eight-entry descriptor ring runs a 30-MB slice
       and holds a 3-MB job as the lookahead. A disabled queue of the same
       direction, last configured as live, gets a 3-MB job, and 20 to 200
       cycles after its DESC_TAIL write it is made batch and enabled in one
       CFG write (``+CASE=joint``) or in two (``+CASE=split``). Six rounds
       per seed sweep that distance on one engine. Every line of the
       lookahead job's input must be read once, DESC_HEAD of its queue must
       stay past it, and the new queue's job must run and complete after it.
       A round whose enable lands outside that distance, or less than a
       round trip before the running slice's last bin, fails the test
   * - ``replace_long_header``
     - A 24-MB slice runs with a batch job whose header has 1,500 bits as
       its lookahead, and a live job with a 1,200-bit header is posted from
       0 to 1,200 cycles after the batch job's header tail read is issued.
       The batch job's tail read before the post and the live job's output
       ahead of the batch job's show the replacement, and the batch job must
       read its tail again and run after the live job. Both NAL units are
       compared with the model. A round without a replacement fails the test

``est_swing`` codes a 32-MB slice of I_16x16 MBs whose coefficients are all
present, with levels of 2 and 15 in turn from MB to MB, and compares the
46-bit est_bits with the model's.

Early context init and job ends
-------------------------------

The encode bank is loaded for the lookahead job while the slice ahead of it
drains, so these tests need to see when that happens. A probe bound into the
record reader logs each job hand-over (``job_valid`` and ``job_ready``, with
the job) and each done, and one bound into the context memory logs each
start of ``enc_init_start`` and the encode bank in the first cycle after
``enc_init_busy`` falls. The bank tells which job an init was for, by
comparison with the model's initialized states. The tests also query the
rate port in every cycle, and its tag tells when the snapshot reaches an MB.

The running slice of the init tests is an I slice of three I_PCM MBs on a
DRAM-fed batch queue. Its samples drain through the packer after the last
context write, which leaves about 60 cycles between the start of the
lookahead job's init and the engine's request for its next job (the
``EARLY_INIT`` lines of ``init_abort`` give the abort's place in that time).
Every round fails when its case was not reached, so a test cannot pass on a
path it missed, and every job is checked by the scoreboard, by the context
check (all of its banks must have been compared) and, when its NAL unit is
whole, by ffmpeg.

For every CABAC job taken, the last init started before the take and after
the previous CABAC job began to code must have left the model's initialized
states of the job taken, or an init must start between the take and the
job's first bin. A bank loaded for the same inputs must not be loaded again,
also when a CAVLC job or a job handed over aborted was taken in between.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``init_reload_idc``, ``init_reload_qp``, ``init_reload_type``
     - The ``s_axis`` packet of a live stream-fed job is sent in the cycle
       the lookahead job's init starts. The live job must replace the
       lookahead job and be taken next, and its bank must be loaded again.
       The two jobs differ only in cabac_init_idc (0 to 1, 1 to 2), in
       SliceQPY (P and B slices) or in the slice type (P to I, I to B)
   * - ``init_reuse``
     - The same with equal slice type, cabac_init_idc and SliceQPY (B and I
       slices). The live job must be taken with the bank as it was loaded
   * - ``init_abort``
     - The queue of a DRAM-fed lookahead job is aborted once its init has
       started. The abort must land before the running job's done, the job
       must complete ABORTED without a hand-over or output, and the next
       job, which differs in the init inputs, must be taken with that bank
       and load it again. In the first round the next job is posted after the abort's
       completion, and the snapshot tag must still name the running slice's
       queue and the MB after its last. Two more rounds abort a stream-fed
       lookahead job, which must be handed over marked as aborted with no
       init and no change of the snapshot tag. The next job then differs in
       the init inputs and must load the bank again, or has the aborted
       job's inputs and must keep it
   * - ``init_cavlc``
     - A live CAVLC job replaces the lookahead job after its init and is
       taken with no init of its own, and the replaced job then runs with
       its bank as it was loaded. In a third round the running slice has no
       I_PCM MB, and the CAVLC job must be taken while the init still runs.
       The snapshot tag must not change while a CAVLC job runs. Then a
       lookahead job is aborted after its init and a CAVLC job and a CABAC
       job follow
   * - ``end_abort``
     - A DRAM-fed and a stream-fed slice ending in I_PCM MBs are aborted
       once the snapshot tag names the MB after their last. The abort must
       land before the job's done. The job must complete ABORTED with the
       whole slice's mb_count, out_bytes, bins and est_bits, err_mb on its
       last MB and the model's NAL unit written. The lookahead job picked
       behind it and a job posted on the queue once enabled again must be
       exact
   * - ``end_error``
     - After the records of a whole slice comes one more beat: a block beat
       where the next header belongs, or the next MB's header with one
       block and no beats after it. The beat follows at once from DRAM and
       400 cycles after the last whole record on ``s_axis``. The job must
       end with the model's ENC_RECORD or ENC_SHORT at the MB after the
       slice, and the next jobs of its queue and of another queue must be
       exact
   * - ``track_cut``
     - Two jobs of the same P slice wait at once. The one on queue 11 runs
       first and is aborted after 2 to 6 MBs, and the one on queue 3 runs
       after the abort's completion. Every bank of the second must be
       compared, which fails when the cut run is given to the first waiting
       job in queue order, and the first job's mb_count must equal the MB
       snapshots of its run

4:2:2 and 4:4:4 coding
----------------------

Slices are drawn with luma and chroma depths (minus 8) of 0 and 0, 1 and 1,
2 and 2, 4 and 4, 6 and 6, 2 and 0, 0 and 2, 3 and 3, and 5 and 1, and
SliceQPY from -QpBdOffsetY to 51. Only the first five pairs carry I_PCM MBs.
The model gives wide records whenever a depth that counts is above 8, and
the scoreboard compares them beat by beat as it does narrow ones.

ffmpeg decodes 8, 9, 10, 12 and 14 bits with equal luma and chroma depths.
The ffmpeg check wraps each slice at the lowest of those at or above both of
the slice's depths (the luma depth alone in 4:0:0), because slice data
without I_PCM does not depend on the depth. A slice with I_PCM MBs is marked
by the testbench and must be wrapped at its own depths, or the check fails.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``desc_hi``
     - Descriptors from the model with one flaw each: a depth field of 7
       (luma, chroma, both, and the chroma depth of 4:0:0), SliceQPY of -1,
       -64, 52 and 63 at 8 bits and below -QpBdOffsetY at 10 and 14 bits.
       Each must complete once with DESC_ERR, out_bytes 0 and no write, on
       one engine while the other codes 8-bit 4:2:0 and 4:0:0 slices, and
       the other engine must complete slices meanwhile. Model slices with
       legal fields run between the refused ones and must be exact:
       ChromaArrayType 2 and 3, each depth above 8, SliceQPY at
       -QpBdOffsetY, 8-bit jobs with the new fields zero, and 4:0:0 jobs
       with a chroma depth, which is ignored. Seed 512 runs CAVLC jobs only
   * - ``enc_422``, ``enc_444``
     - Twelve random I, P and B slices over the depth pairs, CABAC and CAVLC
       in turn, with I_PCM, 8x8 transform and coefficient-heavy MBs, from
       DRAM and from ``s_axis``. The NAL unit must match the model bit for
       bit and decode in ffmpeg
   * - ``dec_422``, ``dec_444``
     - The same slices made by the model, one in four CAVLC, decoded to
       memory and to ``m_axis`` against the model's records
   * - ``loopback_422``, ``loopback_444``
     - The RTL decodes what it encoded, and the model's decode of the RTL's
       NAL unit must give back the source records
   * - ``loopback_400``, ``loopback_420``
     - The same loop on 4:0:0 and 4:2:0 slices over the depth pairs, so
       that those formats are coded at luma depths of 9 to 14 too
   * - ``dec_fixtures_hi``, ``reencode_hi``
     - The slices of the 4:2:2 and 4:4:4 libx264 streams (8 and 10 bits,
       CABAC and CAVLC, I, P and B, QP 0 to 40, lossless 4:4:4, MBAFF 4:2:2)
       are decoded against the model, and ``reencode_hi`` encodes the
       records decoded to memory again, which must give the fixture's bits
       up to the stop bit
   * - ``hi_perf_enc``, ``hi_perf_dec``
     - Eight coefficient-heavy CABAC slices of 40 to 44 MBs, 4:2:2 and
       4:4:4 at 8 and 10 bits, I and P, SliceQPY 12 to 22, alternating
       between two queues with 10% stall on W or ``m_axis``. Bins per cycle
       are counted at the ports as in ``perf_enc`` and must reach 2.0 for
       encode and 1.4 for decode on every slice, the gap between slices
       must stay at or below 100 cycles, and every estimate of 1,024 bits
       or more must lie within 2% of the slice data written. The lowest
       rate of each format and depth is reported
   * - ``hi_wide``
     - Two 10-bit 4:2:2 CABAC MBAFF frames (I and P) of 512 pairs a row and
       two pair rows, with field and frame pairs alternating, encoded,
       decoded to memory and to ``m_axis``, decoded again from the RTL's
       own NAL unit and encoded again, each against the model
   * - ``hi_interleave``
     - Six-MB CABAC I and P slices of 4:0:0, 4:2:0, 4:2:2 and 4:4:4 at 8,
       10 and 14 bits from four queues of each engine, both engines
       released together so that their context inits meet. Every slice
       must be exact and the gap between slices at or below 100 cycles
   * - ``hi_errors``
     - Each new error on one engine while the other codes six heavy 4:2:2
       slices: for encode a level one past its component's range (luma and
       chroma, with the depths unequal), mb_qp_delta one past either end, a
       luma and a chroma PCM sample of 2^BitDepth or more, categories 6 to
       13 outside 4:4:4, 3 and 4 in 4:4:4 and 4:0:0, a 4:2:0 chroma AC
       index of 8 or more and a chroma DC significance bit at 4 or more.
       For decode, a slice coded at 14 bits luma is decoded as 8 bits, so
       its levels or its mb_qp_delta values leave the 8-bit range. Status
       and err_mb must match the model, which must match the MB changed.
       The busy engine's slices must be exact and keep their bin rate
       target
   * - ``hi_interleave_cavlc``
     - The slices of ``hi_interleave`` with half of them in CAVLC, so that
       each engine codes every format and depth once in each entropy mode
       (odd formats in CAVLC in the first round, even ones in the second).
       The checks are those of ``hi_interleave``
   * - ``hi_cavlc_errors``
     - The encoder errors of ``hi_errors`` in CAVLC slices. For decode, a
       CAVLC slice coded at 14 bits is decoded at 8 or 10 bits (luma and
       chroma drawn apart) with one change: a level past the decoding
       range whose level_prefix is still at most 11 + BitDepth, mb_qp_delta
       values past -(26 + QpBdOffsetY / 2) to 25 + QpBdOffsetY / 2, or a
       level of magnitude 2^(8+BitDepth) or more, whose level_prefix must be
       12 + BitDepth or more. Each is DEC_SYNTAX at the MB changed, which
       the model must give. The other engine codes six heavy CAVLC 4:2:2
       and 4:4:4 slices at 8 and 10 bits, which must be exact, and their
       coefficients per cycle are reported with no target
   * - ``hi_cavlc_perf``
     - Coefficients per cycle, counted at the ports as in ``cavlc_perf``,
       one job at a time. The CAVLC 4:2:2 and 4:4:4 fixture slices are
       decoded to ``m_axis`` and their records encoded again, and eight
       heavy model slices of 40 to 44 MBs (4:2:2 and 4:4:4, 8 and 10 bits,
       I and P) are encoded and decoded. The lowest and mean rate of each
       source, direction, format and depth are reported with no target,
       and slices without coefficients are not counted. Every slice must
       be exact and every encode's est_bits must be 256 times the slice
       data written
   * - ``cavlc_hi_nc``
     - Six 4:4:4 CAVLC slices at 8 and 10 bits, I and P, three and four MBs
       wide, with and without MBAFF (pairs alternating between frame and
       field, or drawn), starting at the picture's first MB or inside its
       first row. Every MB codes every CBP bit and each Cb and Cr block
       draws its coefficient count evenly, so nC falls in every range
   * - ``cavlc_hi_dc422``
     - Three 4:2:2 CAVLC I slices of eight MBs at 8, 9 and 10 bits, every
       MB with a chroma part, whose chroma DC blocks walk the 43 cases of
       TotalCoeff with total_zeros and TrailingOnes in turn
   * - ``cavlc_hi_levels``
     - Twelve heavy 4:2:2 and 4:4:4 I slices of four MBs, two for each
       format at 8, 10 and 14 bits. Each block of 15 or 16 coefficients
       holds levels that raise suffixLength to a chosen value and then a
       level with a chosen level_prefix of 14 and up, the pairs taken in
       turn and the levels kept within the depth's range
   * - ``cavlc_hi_ends``
     - Six heavy I slices of six MBs, 4:2:2 and 4:4:4 at 8, 10 and 14
       bits. Every third MB is I_PCM with most samples at 0 or
       2^BitDepth - 1, and every other MB's mb_qp_delta alternates between
       the two ends of its range

The four ``cavlc_hi_`` tests draw their cases with the model generator's
sweep knobs. Each slice is encoded and decoded through the top against the
model, the encoded NAL units must decode in ffmpeg, and the RTL decoder
decodes each NAL unit the RTL encoder wrote, which must give back the
source records. Each test prints how many of each case were coded in each
direction, and fails if either direction missed one.

The units that changed have their own tests of the new formats.

* The binarizer's run (``encbin``) adds ``bin_hi`` on seeds 1 to 3 with
  stall 0 and 30, 19 slices a seed of I and P 4:2:2 and 4:4:4 (one a field
  picture) and every depth pair, compared bin for bin with its case
  generator, and ``model_hi``, 24 model slices a seed compared bit for bit
  with the model's NAL unit and context state after every MB. ``model_hi``
  uses intra and skipped MBs only, so inter MBs of these formats are
  checked by ``bin_hi`` and at the top level.
* ``dec_422_1/2``, ``dec_444_1/2``, ``dec_depth_1`` to ``dec_depth_3`` and
  ``dec_high_1`` run the decoder's testbench on slices of its own encoder
  and of the model in 4:2:2, 4:4:4 and at depths up to 14, with I_PCM,
  errors and MBs larger than 128 record beats.
* ``cavlc_enc_422_1/2``, ``cavlc_enc_444_1/2`` and ``cavlc_enc_deep_1/2``
  run the CAVLC encoder's testbench against the model, and fail unless
  4:2:2 chroma AC blocks 4 to 7, chroma DC blocks of more than four
  coefficients, every category from 6 to 13, levels beyond 16 bits and
  wide PCM beats were reached.
* ``cavlc_dec_1/2`` add 106 slices each of 4:2:2 and 4:4:4 (legal, heavy,
  bit flips, MBAFF and field) after their 4:2:0 and 4:0:0 slices,
  ``cavlc_dec_deep_1/2`` run 144 slices of every format at depths up to 14
  with probes for levels beyond 16 bits, level_prefix above 19, wide PCM
  and wide mb_qp_delta, and ``cavlc_dec_x264_h422``, ``_h444``,
  ``_h422_10`` and ``_h444_10`` decode the CAVLC libx264 fixtures.
* ``nbr_chroma_1/2`` check every response of the neighbor store in every
  chroma format against a table of ITU-T Rec. H.264 Table 6-4 worked out
  for chroma rows 16 high, for each combination of current and left pair,
  field or frame, top or bottom MB, and progressive slices, and
  ``nbr_chroma_sva_1`` binds the store's twin of its bounded proof.
* The record reader's test in ``encbin`` (``enc_rec_init``) adds 54 jobs of
  the new framing and rules with outcomes from the specification, and
  ``packer_1`` to ``packer_3`` send raw tokens of every length from 1 to 16
  bytes at every byte of the word.

Decode error rules
------------------

These tests build decode slices whose error lies where the status rules of
the interface specification meet: a held top record against out_cap, and a
refused CAVLC code just ahead of the stop bit. Each case states the outcome
that the specification gives (status, err_mb, mb_count, the trailer and the
records of the MBs below err_mb) and checks the model against it, and the
scoreboard then checks the completion, the trailer and the records of the
RTL against the model. A legal slice follows every fourth case, and the
cases go to memory unless stated.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``dec_rules_held``
     - MBAFF P and B slices from MB 0, two MBs wide, of one or two pairs,
       whose top MB is skipped and whose bottom MB is I_NxN with mb_qp_delta
       30 (coded at 14 bits luma and decoded at 8 bits), in CABAC and CAVLC,
       and in CAVLC also with a bottom mb_type coded as a value above the
       slice type's range. Each runs with out_cap 16, 17, 24, 31, 32, 47,
       48, 51, 63, 66, 80, 96, 112 and 4,096 and once to ``m_axis``. Every
       case is DEC_SYNTAX at MB 0 with mb_count 0 and the trailer alone
   * - ``dec_rules_pair_cap``
     - MBAFF P and B slices of four pairs from MB 0, two MBs wide, whose
       first pair is one mb_skip_run and whose other MBs are coded, in CAVLC
       and CABAC, with every out_cap from 32 to 47 (room for the top record
       and the trailer, not for the bottom record). Every case is
       DEC_OUT_OVERFLOW at MB 0 with mb_count 0 and the trailer alone
   * - ``dec_rules_refused``
     - CAVLC I slices of one MB, or of two MBs whose first holds a luma
       block of 1 to 16 levels left of the second's Intra16x16DC block.
       The last element before the stop bit is swapped for a refused code:
       a coeff_token that begins no code of nC 0 to 1, 2 to 3, 4 to 7 or 8
       up with the stop bit 16, 17 or 18 bits after its first bit, a
       total_zeros of nine zero bits for TotalCoeff 1 with the stop bit 9
       to 18 bits after it, a run_before of eleven zero bits with 14 zeros
       left and the stop bit 11 to 18 bits after it, and a chroma DC
       level_prefix one zero longer than the longest of 8 bits with the
       stop bit up to two bits later. Every case is DEC_SYNTAX at the last
       MB. The 4:2:0 chroma DC coeff_token table holds every pattern and
       4:2:2 is refused by the descriptor checks, so nC -1 and -2 have no
       case. The cases alternate at random between memory and ``m_axis``

Formal proofs
-------------

SymbiYosys proves the scheduler's ordering rules, the ``s_axis`` port
filter, the neighbor store's MBAFF response order, the decode record
emitter's held MBs and the record reader's pair checks at small sizes, and
each property has a concurrent twin bound in every top-level test or in a
unit run (``formal/README.rst`` lists both). The bounded proofs
start from reset, and an undecided or timed-out run fails.

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Mode
   * - ``ez_sched_arb``
     - 3 queues, weights 0 to 3
     - full proof
   * - ``ez_sched_engine_enc``, ``ez_sched_engine_dec``
     - picks of 2 queues, 8 picks followed
     - bounded, 12 steps
   * - ``ez_sched_ring2``, ``ez_sched_ring4``
     - whole scheduler, 2 queues, 4-entry descriptor rings, 2-entry or
       4-entry completion rings, both engines
     - bounded, 31 steps
   * - ``ez_sched_cpl``
     - completion writer, 2 queues, ring moves and resizes at any step
     - bounded, 16 steps
   * - ``ez_axis_in``
     - 2 queues, 16 beats followed
     - bounded, 11 steps
   * - ``ez_nbr_store``
     - MBAFF slices 1 to 3 pairs wide, line buffer with free data
     - bounded, 30 steps
   * - ``ez_dec_rec``
     - back-to-back jobs, free capacities and back-pressure, one beat
       followed
     - bounded, 13 steps
   * - ``ez_enc_rec``
     - one job of one-beat records, MBAFF or progressive, pictures 1 to 3
       MBs wide and up to 4 MB rows
     - bounded, 16 steps

The depths cover one whole job or packet of each kind. On both engines the
reach runs show a completed job and a completion after an abort pulse to a
running job at step 7, a job run after a replacement at step 8 or
earlier, and an aborted lookahead job and a pick that failed its checks at
step 4. The encoder also completes a job with a header tail read at step 7.
The port filter's reach run delivers a whole packet, a beat after a dropped
packet and a beat after a discarded packet at step 8, and a cut marker at
step 9.
The record emitter's reach run sends a held top MB after its bottom MB and
puts the trailer in the place of a dropped one at step 7, so the proof covers
the first pairs of a job and the start of the next.
In the whole-scheduler proof the decoder gets its first job at step 20, the
first completion record is written at step 22 and the encoder gets its first
job at step 30, so within its depth that proof covers the first jobs of
both engines only. Its twin ``ez_sched_job_chk`` is bound in the scheduler
unit runs ``sched_job_1`` and ``sched_job_2`` only, not in the top-level
tests.

We hold these rules as follows:

- Jobs of one queue complete in ring order, one completion per picked job
  and none for a replaced pick. The engine proof and its twin
  ``ez_sched_engine_order_chk`` hold this in pick order for replaced,
  aborted lookahead and aborted running jobs, and ``ez_sched_order_chk``
  holds ring order at the scheduler's ports. The whole-scheduler proof
  holds ring order, hand-over only of posted and uncompleted jobs and
  completion only after the engine's done up to 31 steps, and its twin
  ``ez_sched_job_chk``, bound beside ``ez_sched_order_chk`` which holds ring
  order, holds them in ``sched_job_1`` and ``sched_job_2``.
- A job is owned by at most one engine, and its completion slot is reserved
  before the pick. The engine proof holds one hand-over per pick, and
  ``ez_sched_order_chk`` checks at every hand-over that no engine holds the
  job and that the unread completions and the jobs ahead of it leave room,
  and at every completion that the ring is not full. The whole-scheduler
  proof and ``ez_sched_job_chk`` check at every hand-over that neither
  engine holds the job.
- A completion is counted only after a write at the slot CPL_TAIL names in
  the ring at CPL_BASE, whatever ring moves came before. ``ez_sched_chk``
  follows CPL_BASE from the host's writes and checks it at every count in
  every test (``cpl_counted_at_tail``), and the proof ``ez_sched_cpl`` holds
  it for the completion writer alone. ``ez_sched_chk`` also checks that every
  record write goes to a slot of a ring whose base a CPL_BASE_HI write set
  whole (``record_in_whole_ring``).
- A lookahead job picked before a disable of its queue is never replaced.
  ``ez_sched_job_chk`` checks it at every replacement in ``sched_job_1``
  and ``sched_job_2``.
- A DRAM-fed job aborted before its offer has made no read, so it is
  dropped and never offered with its abort bit. The engine proofs hold this,
  and ``ez_sched_chk`` checks it in every test.
- A live queue is granted over every batch queue and waits for at most as many
  live picks as there are other queues, and a batch queue of weight ``w``
  waits for at most the other batch queues' weights in batch picks. The
  arbiter proof holds both.
- The port filter drops exactly the beats of disabled or aborted queues up to
  ``tlast`` and passes every other beat once and in order. The port filter
  proof holds this up to 11 steps and its twin in every test.
- A decoded MB's record leaves the emitter once, in order and only when it
  fits, and a held skipped top MB leaves only after its bottom MB's header,
  or never when the bottom MB fails. The record emitter proof holds this up
  to 13 steps and its twin in ``dec_rec_sva_1``.

- The record reader passes every record of a good slice once and in
  order, and passes no record from the first one that breaks a pair, flag
  or address rule or ends an MBAFF slice after a top MB, which ends the
  slice with ENC_RECORD at that MB. The record reader proof holds this on
  one-beat records for up to 16 steps, and its twin
  ``formal/ez_enc_rec_sva.sv`` holds it on whole slices in
  ``il_enc_errors_sva``. The ref_idx check is held by ``il_enc_errors``
  alone.

- Once the running job is done, the engine is offered its lookahead job
  within two cycles while the command ports take commands and the header
  stream is free. The engine proof and its twin hold this.

The bound from the end of the running slice to the start of a live job that
became ready during it is not proved end to end. The arbiter proof bounds the
picks and the engine proof the offer. The whole-scheduler proof states the
rule (a live job ready for 24 cycles when the engine asks is handed over
next, within 6 cycles, with memory answering within two cycles), but no
ask after such a wait lies within its 31 steps. ``ez_sched_job_chk`` holds
the same rule in simulation, where seed 1 reaches it 57 times on the
encoder and 19 times on the decoder.

Planted faults
--------------

``dv/mutants.tsv`` holds deliberate one-line faults drawn with shuf across
the units, half in control logic. ``make mutants`` applies each to a copy of
the design and runs the test named in its row. Rows proved equivalent run as
proofs in ``formal/mutants/``. A row leaves the table only when its line is
gone from the design, and later draws only add rows, with ids after the
largest in the table and never on a line that already has a row.

The table holds 85 rows. Of these, 76 run in CI and are killed by their
tests, 7 are proved equivalent (M11, M16, M23, M39, M58, M68 and M80) and 2
are waived with the reason given in the row (M37 and M43). A kill must come from
a failed check or from the testbench's cycle watchdog, because a build error
or a wall-clock time-out says nothing about the fault. Every unit testbench
therefore bounds its waits in cycles. The decoder, CAVLC and packer
testbenches size the limit from each job's bins, bytes, beats or MBs and name
the wait that ran out, and the others bound each job or the whole run.

A mutant can make a checker report an error on every cycle until the
watchdog ends the run, which once left several gigabytes of log per row.
The simulator's output of a mutant run is therefore cut as it is written
(``dv/scripts/log_cap.sh``) to its first and last 5000 lines. Between them,
every pass line and the first 5000 fail lines are kept, so the test reads
the same verdict from the shortened log. A unit test or ``encbin`` stops at
the first ERROR or TEST FAILED line of a mutant run, and the later benches of
``encbin`` are not run once one has failed, because their verdict fails on
such a line. Top-level tests pass on TEST PASSED alone, so they run to the
end.

The rewrites of the read client, the packer and the residual decoder removed
the lines of M06, M46 (``ez_dma_rd_client.v``), M24 (``ez_packer.v``) and
M29 (``ez_dec_resid.v``), so those rows and the proof of M46 were removed.
Rows M49 to M60 were then drawn for the rewritten and new units: the decoder
parser, the residual and arithmetic decoders, the shared inter plan, the DMA
read buffer, the range stage and the packer. M49 is run with dec_pb_1, which
sees wrong records and then ends on its cycle watchdog when a job never
completes. M56 is run with dec_pb_1 because the encoder leaves the inter
plan's reference and MVD lists open, so encbin cannot see it.

The partition geometry of the binarizer and the decoder then moved into one
module, ``ez_inter_part_blocks``, which removed the line of M32
(``ez_dec_inter.v``). M61 was drawn for the decoder's inter unit and its new
module, and ``dec_pb_1`` kills it.

Interlaced coding moved the lines of 18 rows in the record reader, the
neighbor store, the binarizer, the decoder and the CAVLC encoder, and the
rows follow their unchanged text. The proofs of M11 (the record reader now
holds a flag RAM, which the proof reads as a black box) and M16 were run
again and pass. Rows M62 to M73 were then drawn on the lines that interlaced
coding added or changed, with the draw limited to the new lines of the diff
since release 1.0 (``draw_mutants.sh -l``). They fall in the neighbor store,
the record reader, the binarizer, the CABAC decoder, both CAVLC units, the
decoder's record emitter and the head cache, six in control logic and six
in data. M68 is proved equivalent, because its line only builds constants
of the residual window's slot map. M72 first survived, because no
interlaced slice failed in the bottom MB after a skipped top, so
``dec_il_1`` and ``dec_il_2`` now also cut MBAFF P slices with most MBs
skipped and check that a held top record was dropped.

Rows M74 to M88 were drawn in the same way on the lines that 4:2:2 and 4:4:4
coding added or changed. The record emitter now charges a held top record to
out_cap together with its bottom MB, which removed the line of M72 (the count
given back when a held record was dropped), so that row left the table. The
rows of lines that later changes moved follow their unchanged text. Rows M89
to M92 were drawn on the completion writer's rewrite after a ring move: a
record awaiting its response not marked stale, a stale response counted, a
size write leaving the next slot at the old CPL_TAIL, and owed records
written again newest first. The last is caught only by
``ring_move_held_pair``, which holds two records of one queue across the
move.

Rows M93 to M96 were placed on the completion base written in two halves and
on the lookahead job kept over a disable: the CPL_BASE_LO write moving owed
records as well, the CPL_BASE_HI write keeping the old low half, the kept
flag cleared in the cycle after the disable, and the decode engine replacing
its lookahead job without looking at the flag. Three seeds of
``cpl_base_halves`` pass with M93, so its row names ``sched_1``, where the
record written again in the old ring shows. M96 acts on the decode engine
alone, so its row also names ``sched_1``, which keeps a decode lookahead job
over a direction change.

Row M97 lies in the flop form of the single-port RAM wrapper, which the
product does not build. Only ``ram_sp_1`` builds that form, so its row names
that test.

Rows M98 and M99 were placed on the scheduler's view of the stream head: the
replacement seeing a packet that its queue's purge is discarding, and the
packet at the head competing as live while the only live stream-fed queue
with a descriptor posted is disabled. Both are caught by ``sched_1``.

Layout and gate level
---------------------

``make pnr`` synthesizes each of the 14 units of the top on its own and lays
it out with OpenROAD-flow-scripts on ASAP7, from ``syn/config.mk`` and
``syn/constraints.sdc``, at the slow (WC) and fast (BC) corners. The whole
design is about 440,000 cells, past the 40,000 above which the requirements
allow a layout unit by unit, and it did not route in one piece. The units run
one after another, smallest first, and ``PNR_UNIT`` picks one of them (or
``ez_cabac_top`` for the whole design). A unit fails unless every net is
routed, the router reports no DRC violation, the worst setup and hold slack
at both corners is at least 0 at 2,083 ps, and the equivalence checker proves
the routed netlist equal to its RTL. The proof has two steps, the RTL against
the synthesized netlist and that netlist against the routed one, and only the
checker's success code passes either. ``syn/layout_report.py`` prints the
figures and fails on a missing report or figure. Every check of every unit
runs before the target fails.

The same constraints serve the top and every unit. Every port but the clock
has a minimum and a maximum delay. A unit's ports are nets between units, so
the far side of each port is given a third of the period (694 ps) for setup,
and the unit keeps the rest. Both input delays are counted from the clock
pin of the unit's own earliest register, at each corner, because the
neighboring unit's registers sit on the same tree: an input changes no
earlier than 32 ps (the fastest clock-to-Q at BC) and settles no later than
694 ps after the clock reaches that register. An output is held for 40 ps. Hold has its own clock
uncertainty of 20 ps, against 50 ps for setup. The two sides of a path
between units then add up to more than one period, so such a path is timed
whole only by ``make synth``. The reset is untimed until the clock tree is
built and timed from then on with the same delays (``syn/post_cts.tcl``),
which also moves both input delays' reference to the earliest register once
the tree exists. Every unit with SRAM tiles places them by one rule
(``syn/macro_place.tcl``): columns in pairs with their pin edges facing a
channel of cells, every pin centred on an M4 and an M5 track, and a thin M5
obstruction over each pin edge, so that the router reaches the pins on M4
without a via whose landing would come within spacing of the tile's own
power rails.

The equivalence checker gave no answer within an hour on the whole
synthesized netlist, so ``make equiv`` takes the design apart. Each of the 14
instances of ``ez_cabac_top`` is synthesized as its own top, with the same
constraints and clock as the whole design, and proved against its RTL. The
top itself is then synthesized with every unit module as a black box and
proved with the units compared at their pins, which covers the logic and
wiring between them. The SRAM macros are compared at their pins in every
run. Only the checker's success code passes, a unit without an answer
fails, and every unit runs before the target fails. Twelve of the 15 runs
let an unknown value of the RTL take any value in the netlist, since the
reference holds unknown constants where an if-else chain has no final
else, and four units (the CAVLC encoder, the decode engine, the binarizer
and the neighbor store) hold an indexed read whose index can exceed its
array. In the neighbor store this is the left-edge remap, whose row index
only takes values inside the edge. These proofs cover netlists built unit by unit, not
the netlist of ``make synth``, which is optimized across units.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Cells
     - Synthesis (s)
     - Check (s)
     - Result
   * - ``u_axis_in``
     - ``ez_axis_in``
     - 4,276
     - 4
     - 8
     - proved
   * - ``u_cavlc_enc``
     - ``ez_cavlc_enc``
     - 20,599
     - 13
     - 26
     - proved
   * - ``u_ctx_mem``
     - ``ez_ctx_mem``
     - 108,172
     - 40
     - 70
     - proved
   * - ``u_dec_cabac``
     - ``ez_dec_cabac``
     - 79,835
     - 160
     - 432
     - proved
   * - ``u_dec_front``
     - ``ez_dec_front``
     - 1,793
     - 3
     - 8
     - proved
   * - ``u_dec_nbr``
     - ``ez_nbr_store``
     - 9,896
     - 6
     - 15
     - proved
   * - ``u_dec_rec``
     - ``ez_dec_rec``
     - 4,056
     - 3
     - 6
     - proved
   * - ``u_dma``
     - ``ez_dma``
     - 35,331
     - 12
     - 25
     - proved
   * - ``u_enc_bae``
     - ``ez_enc_bae``
     - 25,918
     - 25
     - 762
     - proved
   * - ``u_enc_bin``
     - ``ez_enc_bin``
     - 32,714
     - 30
     - 82
     - proved
   * - ``u_enc_rec``
     - ``ez_enc_rec``
     - 8,817
     - 7
     - 17
     - proved
   * - ``u_packer``
     - ``ez_packer``
     - 4,625
     - 4
     - 11
     - proved
   * - ``u_rate_est``
     - ``ez_rate_est``
     - 60,577
     - 22
     - 72
     - proved
   * - ``u_sched``
     - ``ez_sched``
     - 46,045
     - 31
     - 70
     - proved
   * - Glue
     - ``ez_cabac_top``, units as boxes
     - 208
     - 2
     - 3
     - proved

These figures come from one ``make equiv`` run on the RTL of release 1.2
before the repairs to the scheduler, the record reader, the record emitter
and the CAVLC decoder. On the repaired RTL the glue was proved again, and
every unit is proved by the two equivalence steps of ``make pnr``. That run
used ``EQUIV_CORES=2`` and which took 33 minutes in all (442,862 cells, 362 s of
synthesis and 1,607 s of checks) on a machine shared with other runs. The
arithmetic encoder's check grew from 34 s to 762 s with its raw tokens of
1 to 16 bytes. In the decode engine the indexed reads past an array's end
include the residual stage's context options, which read ``abs_ctx_reg``.

The synthesized netlist of the whole design also runs in the simulator with
the ASAP7 cell models and the macro models of ``dv/macros``. Specify blocks
are off, so these runs check function and reset, not timing. Every register
starts at X, with no random start state. None of these targets runs in CI.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``make gate-reset``
     - ``dv/gate/tb_gate_reset.sv`` holds ``aresetn`` low for one cycle with
       every input at 0, then keeps the inputs idle for 32 cycles. Before
       every rising edge from the first, each of the 14 control outputs
       (every valid and ready output of the AXI4-Lite, AXI4, AXI4-Stream and
       rate ports, and ``irq``) must be known, and low while ``aresetn`` is
       low. The count of unknown data output bits is printed but not judged,
       since the interface only defines data behind a valid.
   * - ``make gate-test``
     - The top-level tests of ``dv/gate/tests.list`` with the reference model
       and the scoreboard: ``enc_dram`` and ``dec_dram`` encode and decode I
       slices through memory, ``enc_inter`` encodes P and B slices through
       memory, and ``dec_inter`` decodes them from memory with records
       written to memory and to ``m_axis``. ``il_gate_enc`` and
       ``il_gate_dec`` encode and decode 16 MBAFF and field slices (I, P
       and B, CABAC and CAVLC) against the model, the decodes alternating
       between memory and ``m_axis``. ``enc_422``, ``enc_444``, ``dec_422`` and
       ``dec_444`` run with ``+SLICES=4``, four I, P and B slices each at 8,
       9, 10 and 12 bits, CABAC and CAVLC in turn. Every encoded slice also decodes in ffmpeg. The bound
       checkers and the context probes name RTL modules and unit ports, which
       the flat netlist does not keep, so they are left out (the definition
       ``EZ_GATE_LEVEL``) and the context banks are checked only through the
       outputs.

Both gate-level targets were last run on the netlist of 445,151 cells
(72,161 registers) that synthesis gives for the RTL of release 1.2. ``make
gate-reset`` passed. Before the first edge 10 of the 14 control outputs
were X, and after one reset cycle all were known and low. After 32 idle
cycles 368 of the 658 data output bits were still X. ``make gate-test``
passed all ten tests: ``enc_dram`` (8,536 cycles), ``dec_dram`` (10,004
cycles), ``enc_inter`` (92,168 cycles), ``dec_inter`` (173,433 cycles),
``il_gate_enc`` (10,886 cycles), ``il_gate_dec`` (17,210 cycles),
``enc_422`` (2,438 cycles), ``enc_444`` (3,709 cycles), ``dec_422`` (5,098
cycles) and ``dec_444`` (6,346 cycles), and ffmpeg decoded the 42 encoded
slices.

To find the unit behind a gate-level failure we ran ``dec_dram`` with one
unit's netlist from ``make equiv`` in place of its RTL and every other unit
in RTL, from X. Only the decode engine's netlist failed, and it passed from
a random start state.

``make pnr`` passed for every one of the 14 units of release 1.0, each with
both equivalence steps proved. All 14 units have been laid out again with
the RTL and constraints of release 1.2, each with both equivalence steps
proved, and all 14 pass every check. ``make synth`` and both gate-level
targets have been run on that RTL and give the figures above. The README gives each unit's figures from its own
``make pnr PNR_UNIT=<module>`` run. The earlier run of the whole design
reached detailed routing, which stopped with 10,066 violations left after
five rounds and nets unrouted.
