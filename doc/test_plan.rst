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
- Bound checkers assert handshakes, FIFOs, range bounds after every bin, one
  completion per picked job and the ring invariants in every run.
- The context banks agree with the model after every MB, in every top-level
  test (see Context agreement below).
- Throughput and slice gaps are counted at the ports as the interface
  specification defines them (see Performance below).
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
- the encode bank in the first cycle after ``enc_init_busy`` falls and the
  snapshot bank in the cycle after each ``snap_take``, against the model's
  encode,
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
without the model, or one failing before its first MB) is not judged. A job
that completes OK with no bank matched fails the test, so a lost probe or a
wrong first bank cannot pass unseen.

Performance
-----------

The testbench counts throughput and slice gaps at the ports, with the
memory model, the ``s_axis`` driver and the ``m_axis`` sink noting the
time of each beat they exchange, and takes bins from the model. The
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

``gap`` runs 6-MB slices on four queues per path with reads of 40 to 60
cycles. The decoded records go to ``m_axis``, or to memory with
``+DEC_MEMORY``. The gap and throughput tests print a ``GAP`` line for
every gap. It gives the cycles from the last output beat of the slice before
to the next slice's first input beat, first AW, first and last output beat,
with the slice's output bytes and the bins of its first MB.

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

P and B slice decode
--------------------

- ``dec_inter`` decodes random legal P and B slices (1 to 16 references per
  list, 4:2:0 and 4:0:0, to memory and to ``m_axis``) until every MB type,
  sub-MB type, skip and inter 8x8 transform has appeared, and compares the
  records with the model. With ``+ERRORS`` it damages mb_type and mvd bins,
  cuts slices inside an MB and codes MBs past the picture, beside 44-MB
  encode jobs, and checks status and err_mb against the model's decode of
  the same bytes.
- ``dec_fixtures_inter`` decodes the P and B slices of the libx264 streams
  (B pyramids, temporal and spatial direct, weighted prediction, several
  references, the 8x8 transform, pictures 8,192 pixels wide) and re-encodes
  them bit for bit.
- The decoder's own testbench runs random P and B slices (``dec_pb_1``,
  ``dec_pb_2``) and damaged ones (``dec_pb_errors``), and compares the
  decode bank with the model after every MB.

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
  encoder runs. ``cavlc_perf`` reports coefficients per cycle.
- The units' own testbenches (``cavlc_enc_1/2``, ``cavlc_dec_1/2``,
  ``cavlc_dec_x264``) compare against the model with random stall.

Scheduling
----------

``sched_deferred_abort`` aborts a deferred batch job before its input read
and checks that it completes ABORTED with no read while the live job runs.
The scheduler's own testbench covers the hand-over meeting a replacement,
weight writes in a turn and a replaced pick that began a turn.

Formal proofs
-------------

SymbiYosys proves the scheduler's ordering rules and the ``s_axis`` port
filter at small sizes, and each property has a concurrent twin bound in
every top-level test (``formal/README.rst`` lists both). The bounded proofs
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
   * - ``ez_axis_in``
     - 2 queues, 16 beats followed
     - bounded, 11 steps

The depths cover one whole job or packet of each kind. On both engines the
reach runs show a completed job and a completion after an abort pulse to a
running job at step 7, a job run after a replacement at step 8 or
earlier, and an aborted lookahead job and a pick that failed its checks at
step 4. The encoder also completes a job with a header tail read at step 7.
The port filter's reach run delivers a whole packet, a beat after a dropped
packet and a beat after a discarded packet at step 8, and a cut marker at
step 9.

We hold these rules as follows:

- Jobs of one queue complete in ring order, one completion per picked job
  and none for a replaced pick. The engine proof and its twin
  ``ez_sched_engine_order_chk`` hold this in pick order for replaced,
  aborted lookahead and aborted running jobs, and ``ez_sched_order_chk``
  holds ring order at the scheduler's ports.
- A job is owned by at most one engine, and its completion slot is reserved
  before the pick. The engine proof holds one hand-over per pick, and
  ``ez_sched_order_chk`` checks at every hand-over that no engine holds the
  job and that the unread completions and the jobs ahead of it leave room,
  and at every completion that the ring is not full.
- A live queue is granted over every batch queue and waits for at most as many
  live picks as there are other queues, and a batch queue of weight ``w``
  waits for at most the other batch queues' weights in batch picks. The
  arbiter proof holds both.
- The port filter drops exactly the beats of disabled or aborted queues up to
  ``tlast`` and passes every other beat once and in order. The port filter
  proof holds this up to 11 steps and its twin in every test.

- Once the running job is done, the engine is offered its lookahead job
  within two cycles while the command ports take commands and the header
  stream is free. The engine proof and its twin hold this.

The bound from the end of the running slice to the start of a live job that
became ready during it is not proved end to end. The arbiter proof bounds the
picks and the engine proof the offer, but the replacement, the new pick and
its load lie between them, and the time they take depends on the head
cache's memory reads, which the wrappers leave free.

Planted faults
--------------

``dv/mutants.tsv`` holds deliberate one-line faults drawn with shuf across
the units, half in control logic. ``make mutants`` applies each to a copy of
the design and runs the test named in its row. Rows proved equivalent run as
proofs in ``formal/mutants/``. A row leaves the table only when its line is
gone from the design, and later draws only add rows, with ids after the
largest in the table and never on a line that already has a row.
