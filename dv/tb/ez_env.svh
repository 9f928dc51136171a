// Slice parameters and generator knobs handed to the model.
class ez_slice;
  bit entropy = 0;
  int slice_type = 2;
  int init_idc = 0;
  rand int qp = 26;
  rand int chroma = 1;
  rand bit t8x8 = 1;
  rand int width = 4;
  rand int height = 4;
  rand int first_mb = 0;
  rand int mb_count = 8;
  int nal_ref_idc = 3;
  bit idr = 1;
  bit zero_byte = 1;
  rand int gen_seed = 1;
  int pcm_pct = -1;
  int i16_pct = -1;
  int t8x8_pct = -1;
  int level_limit_pct = -1;
  int qpd_pct = -1;
  int skip_pct = -1;
  int intra_pct = -1;
  int mvd_limit_pct = -1;
  bit heavy = 0;
  bit pcm_align_random = 0;
  longint out_cap = -1;
  int mb_limit = 4;
  int nref0 = 0;
  int nref1 = 0;
  bit direct8x8 = 1;

  // INTERLACED CODING
  // first_mb counts MB pairs and height MB rows of the picture being coded (a field's own rows).
  bit field_pic = 0;
  bit mbaff = 0;
  bit bottom_field = 0;
  int field_pct = -1;  // MBAFF pairs that are field pairs
  bit pair_alt = 0;  // pair (row r, column c) is a field pair when r + c is odd

  // 4:2:2 AND 4:4:4 CODING
  // chroma holds ChromaArrayType.
  int depth_luma = 0;  // bit_depth_luma_minus8
  int depth_chroma = 0;  // bit_depth_chroma_minus8

  // SHAPE OF A SMALL RANDOM SLICE
  constraint c_picture {
    width inside {[1 : 6]};
    height inside {[1 : 4]};
  }
  constraint c_slice {
    first_mb inside {[0 : 23]};
    first_mb < width * height;
    mb_count inside {[1 : 12]};
    mb_count <= mb_limit;
    first_mb + mb_count <= width * height;
  }
  constraint c_coding {
    qp inside {[16 : 40]};
    chroma inside {[0 : 1]};
  }

  function int pic_size();
    return width * height;
  endfunction

  // Address of the first MB, which counts pairs in MBAFF
  function int first_address();
    return mbaff ? 2 * first_mb : first_mb;
  endfunction

  function bit interlaced();
    return field_pic || mbaff || bottom_field || field_pct >= 0 || pair_alt;
  endfunction
endclass

typedef bit [EZ_CTX_BANK_W-1:0] ez_bank;

// Context states of one CABAC job: the model's after init and after each MB, and those seen.
class ez_ctx_track;
  ez_job job;
  int slice_type;
  int first_mb;
  int width;
  ez_bank expected[$];  // [0] after init, [k+1] after MB k
  ez_bank seen[$];
  ez_ctx_track source;  // encode job whose banks a loopback decode must reproduce
  bit closed;
  bit whole;  // closed by a run that took every bank of the model
endclass

// An encode run that ended before the last MB of every job it can belong to. Its owner is the
// one whose completion reports as many MBs as the run took MB snapshots.
class ez_ctx_cut;
  ez_ctx_track candidates[$];
  int mbs;
  realtime ended;
endclass

// Compares the decode bank after every MB, and the encode bank at every snapshot, with the model.
class ez_ctx_check;
  ez_scoreboard sb;
  ez_ctx_track track_of[ez_job];
  int encode_compared;
  int decode_compared;
  int loop_compared;
  int mismatches;
  int reported_max = 8;
  bit trace = $test$plusargs("CTX_TRACE");

  // ENCODE RUN
  ez_ctx_track enc_candidates[$];
  int enc_snaps;
  bit enc_running;
  ez_ctx_cut enc_cuts[$];
  int cuts_owned;
  int cuts_unowned;

  // DECODE RUN
  ez_ctx_track dec_candidates[$];
  bit dec_running;
  bit dec_updated;
  bit dec_identified;
  int dec_first_mb;
  bit dec_init_pending;
  ez_bank dec_init_bank;

  // Context 276 (end_of_slice_flag) is never stored or updated, and ctxIdx 11 to 59 have no
  // initial values in I slices, so neither is compared.
  static function ez_bank mask(int slice_type);
    ez_bank keep = '1;
    keep[7*276+:7] = '0;
    if (slice_type == EZ_SLICE_I) keep[7*11+:7*49] = '0;
    return keep;
  endfunction

  static function bit same(ez_bank a, ez_bank b, int slice_type);
    return ((a ^ b) & mask(slice_type)) == '0;
  endfunction

  static function string difference(ez_bank seen, ez_bank expected, int slice_type);
    ez_bank diff = (seen ^ expected) & mask(slice_type);
    int count = 0;
    string first = "";
    for (int c = 0; c < EZ_MODEL_CTX_COUNT; c++)
      if (diff[7*c+:7] != 0) begin
        if (count == 0)
          first = $sformatf("ctxIdx %0d is pStateIdx %0d valMPS %0d, expected %0d %0d", c,
                            seen[7*c+1+:6], seen[7*c], expected[7*c+1+:6], expected[7*c]);
        count++;
      end
    return $sformatf("%0d contexts differ, first %s", count, first);
  endfunction

  function new(ez_scoreboard sb);
    this.sb = sb;
  endfunction

  // Jobs the scoreboard waits for, with the model's banks, that a run of banks can belong to.
  function void waiting(bit decode, ref ez_ctx_track tracks[$]);
    tracks.delete();
    for (int q = 0; q < 16; q++)
      foreach (sb.pending[q][i]) begin
        ez_job job = sb.pending[q][i];
        if (job.decode == decode && track_of.exists(job) && !track_of[job].closed)
          tracks.push_back(track_of[job]);
      end
  endfunction

  // A CABAC job made without the model may own the run, which then cannot be judged.
  function bit unknown_waiting(bit decode);
    for (int q = 0; q < 16; q++)
      foreach (sb.pending[q][i]) begin
        ez_job job = sb.pending[q][i];
        if (job.decode == decode && !job.desc[EZ_D_ENTROPY] && job.status != EZ_ST_DESC_ERR &&
            !track_of.exists(job))
          return 1;
      end
    return 0;
  endfunction

  function void forget();
    foreach (track_of[job]) track_of[job].closed = 1;
    enc_candidates.delete();
    dec_candidates.delete();
    enc_cuts.delete();
    enc_running = 0;
    dec_running = 0;
  endfunction

  function void report(ez_ctx_track track, string what, ez_bank seen, ez_bank expected);
    mismatches++;
    if (mismatches <= reported_max)
      ez_log::error($sformatf("%s: %s: %s", track.job.name, what,
                              difference(seen, expected, track.slice_type)));
  endfunction

  // Banks are read in the cycle after a snapshot load, the neighbor update or the end of init. An
  // encode run starts with the snapshot of its initialized bank, because the bank can be loaded
  // before its job is taken.
  task run();
    bit enc_first = 0;
    bit enc_sample = 0;
    bit dec_sample = 0;
    bit dec_busy = 0;
    int dec_addr = 0;
`ifdef EZ_GATE_LEVEL
    // A netlist keeps no unit ports, so the banks are left to the scoreboard's output checks.
    return;
`else
    forever begin
      @(posedge tb_top.clk);
      if (!tb_top.ctl.aresetn) begin
        close_encode();
        close_decode();
        enc_first = 0;
        enc_sample = 0;
        dec_sample = 0;
        dec_busy = 0;
        dec_init_pending = 0;
        continue;
      end

      if (enc_first) start_encode();
      if (enc_first || enc_sample) encode_bank(tb_top.dut.u_ctx_mem.snap_state);
      if (enc_cuts.size() > 0) own_cuts();
      if (dec_busy && !tb_top.dut.u_ctx_mem.dec_init_busy)
        decode_init(tb_top.dut.u_ctx_mem.dec_state);
      if (dec_sample) decode_update(dec_addr, tb_top.dut.u_ctx_mem.dec_state);

      dec_busy = tb_top.dut.u_ctx_mem.dec_init_busy;
      enc_first = tb_top.dut.u_ctx_mem.snap_init;
      enc_sample = tb_top.dut.u_ctx_mem.snap_take;
      if (tb_top.dut.u_dec_nbr.slice_start) start_decode(tb_top.dut.u_dec_nbr.slice_first_mb,
                                                         tb_top.dut.u_dec_nbr.slice_width_mbs);
      dec_sample = tb_top.dut.u_dec_nbr.upd_valid && tb_top.dut.u_dec_nbr.upd_ready;
      dec_addr = tb_top.dut.u_dec_nbr.upd_mb_addr;
    end
`endif
  endtask

  // ENCODE
  // Close a job only after a run that took an MB snapshot. A job aborted after the engine took it
  // but before its first MB still takes its initialized bank, which matches every waiting job with
  // the same init inputs, so it would close a job still to run.
  function void close_encode();
    ez_ctx_track pick = null;
    ez_ctx_cut cut;
    if (!enc_running || enc_snaps < 2) begin
      enc_candidates.delete();
      enc_running = 0;
      return;
    end
    foreach (enc_candidates[i])
      if (enc_candidates[i].expected.size() == enc_snaps) begin
        pick = enc_candidates[i];
        break;
      end
    if (pick != null) begin
      pick.closed = 1;
      pick.whole = 1;
    end else if (enc_candidates.size() > 0) begin
      // A run cut short also matches every waiting job that starts with the same MBs, and the
      // first of them in queue order may still be to run, so the completions decide.
      cut = new();
      cut.candidates = enc_candidates;
      cut.mbs = enc_snaps - 1;
      cut.ended = $realtime;
      enc_cuts.push_back(cut);
    end
    enc_candidates.delete();
    enc_running = 0;
  endfunction

  // A cut run belongs to the candidate whose completion counts its MBs. Once every candidate has
  // completed without such a count, the run is dropped and no job is closed by it.
  function void own_cuts();
    ez_ctx_cut still[$];
    foreach (enc_cuts[c]) begin
      ez_ctx_track owner = null;
      bit open = 0;
      foreach (enc_cuts[c].candidates[i]) begin
        ez_job job = enc_cuts[c].candidates[i].job;
        if (!job.done) open = 1;
        else if (job.completion[EZ_C_MB_COUNT+:18] == enc_cuts[c].mbs &&
                 job.completion[EZ_C_STATUS+:8] != EZ_ST_OK && owner == null)
          owner = enc_cuts[c].candidates[i];
      end
      if (owner != null) begin
        owner.closed = 1;
        cuts_owned++;
        if (trace)
          $display("%0t contexts: run of %0d MBs cut at %0t belongs to %s", $time,
                   enc_cuts[c].mbs, enc_cuts[c].ended, owner.job.name);
      end else if (!open) begin
        cuts_unowned++;
        if (trace)
          $display("%0t contexts: run of %0d MBs cut at %0t matches no completion", $time,
                   enc_cuts[c].mbs, enc_cuts[c].ended);
      end else begin
        still.push_back(enc_cuts[c]);
      end
    end
    enc_cuts = still;
  endfunction

  function void start_encode();
    close_encode();
    enc_running = 1;
    enc_snaps = 0;
    waiting(0, enc_candidates);
  endfunction

  // The encode jobs that the bank can belong to are narrowed at every snapshot, since the engine's
  // order of jobs across queues is the arbiters' choice. The first bank of a run is the initialized
  // one, the others are taken at MB ends.
  function void encode_bank(ez_bank bank);
    ez_ctx_track still[$];
    int k = enc_snaps++;
    if (!enc_running) return;
    foreach (enc_candidates[i])
      if (enc_candidates[i].expected.size() > k &&
          same(bank, enc_candidates[i].expected[k], enc_candidates[i].slice_type))
        still.push_back(enc_candidates[i]);
    if (still.size() == 0) begin
      // A run whose initialized bank matches no job is left to the final check.
      foreach (enc_candidates[i])
        if (k > 0 && enc_candidates[i].expected.size() > k && !unknown_waiting(0)) begin
          report(enc_candidates[i], $sformatf("encode bank after MB %0d differs from the model",
                                              enc_candidates[i].first_mb + k - 1), bank,
                 enc_candidates[i].expected[k]);
          enc_candidates[i].closed = 1;
          break;
        end
      enc_candidates.delete();
      enc_running = 0;
      return;
    end
    // A job still to run may have matched the first banks of another job's run, and those banks
    // are dropped when a run starts, so that seen holds the job's own run.
    foreach (still[i]) begin
      if (k == 0) still[i].seen.delete();
      still[i].seen.push_back(bank);
    end
    encode_compared++;
    enc_candidates = still;
  endfunction

  // DECODE
  // Close a job only after a run that decoded an MB. The initialized bank alone also matches a job
  // that failed before its first MB, which has no track, and would close a job still to run.
  function void close_decode();
    if (dec_running && dec_identified && dec_updated && dec_candidates.size() > 0)
      dec_candidates[0].closed = 1;
    dec_candidates.delete();
    dec_running = 0;
  endfunction

  function void start_decode(int first_mb, int width);
    ez_ctx_track tracks[$];
    if (trace) $display("%0t contexts: decode slice at MB %0d", $time, first_mb);
    close_decode();
    dec_running = 1;
    dec_updated = 0;
    dec_identified = 0;
    dec_first_mb = first_mb;
    waiting(1, tracks);
    foreach (tracks[i])
      if (tracks[i].first_mb == first_mb && tracks[i].width == width)
        dec_candidates.push_back(tracks[i]);
    if (dec_init_pending) decode_init(dec_init_bank);
  endfunction

  // Initialization may end before or after the neighbor store is told of the slice, and that of a
  // job failing at its first MB may overlap the next job's, so a bank that matches no job leaves
  // the jobs as they were and the first MB decides.
  function void decode_init(ez_bank bank);
    ez_ctx_track still[$];
    if (trace)
      $display("%0t contexts: decode init, run %0d updated %0d candidates %0d", $time, dec_running,
               dec_updated, dec_candidates.size());
    if (!dec_running || dec_updated) begin
      dec_init_pending = 1;
      dec_init_bank = bank;
      return;
    end
    dec_init_pending = 0;
    foreach (dec_candidates[i])
      if (same(bank, dec_candidates[i].expected[0], dec_candidates[i].slice_type))
        still.push_back(dec_candidates[i]);
    if (still.size() == 0) return;
    dec_identified = 1;
    decode_compared++;
    dec_candidates = still;
  endfunction

  function void decode_update(int addr, ez_bank bank);
    ez_ctx_track still[$];
    int k = addr - dec_first_mb + 1;
    if (trace)
      $display("%0t contexts: decode update MB %0d, run %0d identified %0d candidates %0d", $time,
               addr, dec_running, dec_identified, dec_candidates.size());
    if (!dec_running) return;
    dec_updated = 1;
    foreach (dec_candidates[i])
      if (dec_candidates[i].expected.size() > k &&
          same(bank, dec_candidates[i].expected[k], dec_candidates[i].slice_type))
        still.push_back(dec_candidates[i]);
    if (still.size() == 0) begin
      if (trace)
        foreach (dec_candidates[i])
          if (dec_candidates[i].expected.size() > k)
            $display("%0t contexts: against %s: %s", $time, dec_candidates[i].job.name,
                     difference(bank, dec_candidates[i].expected[k], dec_candidates[i].slice_type));
      if (dec_candidates.size() > 0 && dec_identified && !unknown_waiting(1)) begin
        ez_ctx_track track = dec_candidates[0];
        if (track.expected.size() > k)
          report(track, $sformatf("decode bank after MB %0d differs from the model", addr), bank,
                 track.expected[k]);
        track.closed = 1;
      end
      dec_candidates.delete();
      dec_running = 0;
      return;
    end
    dec_identified = 1;
    foreach (still[i]) begin
      while (still[i].seen.size() < k) still[i].seen.push_back('0);
      still[i].seen.push_back(bank);
      if (still[i].source != null && still[i].source.seen.size() > k) begin
        loop_compared++;
        if (!same(bank, still[i].source.seen[k], still[i].slice_type))
          report(still[i], $sformatf("decode bank after MB %0d differs from the encoder's", addr),
                 bank, still[i].source.seen[k]);
      end
    end
    decode_compared++;
    dec_candidates = still;
  endfunction

  // A finished CABAC job with no bank matched had a wrong first bank, or the probes were lost.
  function void final_check();
    int missed = 0;
    string first = "";
`ifdef EZ_GATE_LEVEL
    $display("contexts: not probed in a netlist");
    return;
`endif
    foreach (track_of[job])
      if (job.done && job.completion[7:0] == EZ_ST_OK && track_of[job].expected.size() > 1 &&
          track_of[job].seen.size() == 0) begin
        if (missed == 0) first = job.name;
        missed++;
      end
    if (missed > 0)
      ez_log::error($sformatf("contexts: no bank of %0d finished jobs matched the model, the first is %s",
                              missed, first));
    if (mismatches > reported_max)
      ez_log::error($sformatf("contexts: %0d bank mismatches in all", mismatches));
    $display("contexts: %0d encode snapshots, %0d decode MBs compared with the model, %0d decode MBs with the encoder",
             encode_compared, decode_compared, loop_compared);
    if (cuts_owned + cuts_unowned > 0)
      $display("contexts: %0d cut encode runs owned by a completion's MB count, %0d by none",
               cuts_owned, cuts_unowned);
  endfunction
endclass

class ez_env;
  virtual ez_ctl_if ctl;
  virtual ez_rate_if rate;
  ez_axi_mem mem;
  ez_axil_host host;
  ez_axis_driver source;
  ez_axis_sink sink;
  ez_scoreboard sb;
  ez_ctx_check ctx;
  string test_name;
  int seed;
  bit [31:0] next_tag;
  int jobs_made;
  ez_packet packet_of[ez_job];
  ez_job posted[$];
  int first_mb_bins[ez_job];
  realtime period;

  function new(virtual ez_ctl_if ctl, virtual ez_axi_if axi, virtual ez_axil_if axil,
               virtual ez_axis_if s_axis, virtual ez_axis_if m_axis, virtual ez_rate_if rate,
               string test_name, int seed);
    this.ctl = ctl;
    this.rate = rate;
    this.test_name = test_name;
    this.seed = seed;
    mem = new(axi);
    sb = new(mem);
    sb.test_name = test_name;
    sb.seed = seed;
    void'($value$plusargs("OUT_DIR=%s", sb.out_dir));
    host = new(axil, mem, sb);
    source = new(s_axis);
    sink = new(m_axis, sb);
    ctx = new(sb);
    void'($value$plusargs("M_AXIS_STALL=%d", sink.stall_pct));
    next_tag = {seed[7:0], 24'h000001};
  endfunction

  task start();
    host.clear();
    rate.query_valid <= 1'b0;
    rate.query_ctx <= '0;
    rate.query_bin <= '0;
    fork
      mem.run();
      host.count_cycles();
      source.run();
      sink.run();
      ctx.run();
      measure_period();
    join_none
  endtask

  task measure_period();
    realtime start;
    @(posedge ctl.clk);
    start = $realtime;
    @(posedge ctl.clk);
    period = $realtime - start;
  endtask

  task apply_reset(int cycles = 8);
    @(posedge ctl.clk);
    ctl.aresetn <= 1'b0;
    repeat (cycles) @(posedge ctl.clk);
    ctl.aresetn <= 1'b1;
    @(posedge ctl.clk);
  endtask

  // Jobs cut by a reset are never completed, so the host and the scoreboard forget them.
  function void forget_jobs();
    for (int q = 0; q < 16; q++) begin
      sb.pending[q].delete();
      sb.stream_wait[q].delete();
    end
    host.forget_queues();
    source.flush();
    ctx.forget();
  endfunction

  task wait_cycles(int count);
    repeat (count) @(posedge ctl.clk);
  endtask

  // MODEL
  function void model_setup(ez_slice slice);
    ez_model_init();
    void'(ez_model_set(EZ_P_ENTROPY, slice.entropy));
    void'(ez_model_set(EZ_P_SLICE_TYPE, slice.slice_type));
    void'(ez_model_set(EZ_P_INIT_IDC, slice.init_idc));
    void'(ez_model_set(EZ_P_SLICE_QP, slice.qp));
    void'(ez_model_set(EZ_P_CHROMA, slice.chroma));
    void'(ez_model_set(EZ_P_T8X8, slice.t8x8));
    void'(ez_model_set(EZ_P_NREF0, slice.nref0));
    void'(ez_model_set(EZ_P_NREF1, slice.nref1));
    void'(ez_model_set(EZ_P_DIRECT8X8, slice.direct8x8));
    void'(ez_model_set(EZ_P_NAL_REF_IDC, slice.nal_ref_idc));
    void'(ez_model_set(EZ_P_IDR, slice.idr));
    void'(ez_model_set(EZ_P_ZERO_BYTE, slice.zero_byte));
    if (!slice.idr) begin
      int frame_num = 4 + (slice.gen_seed & 32'h7fff_ffff) % 12;
      void'(ez_model_set(EZ_P_FRAME_NUM, frame_num));
      void'(ez_model_set(EZ_P_POC_LSB, 2 * frame_num));
    end
    void'(ez_model_set(EZ_P_WIDTH, slice.width));
    void'(ez_model_set(EZ_P_PIC_SIZE, slice.pic_size()));
    void'(ez_model_set(EZ_P_FIRST_MB, slice.first_mb));
    void'(ez_model_set(EZ_G_MB_COUNT, slice.mb_count));
    if (slice.out_cap >= 0) void'(ez_model_set(EZ_P_OUT_CAP, slice.out_cap));
    if (slice.pcm_pct >= 0) void'(ez_model_set(EZ_G_PCM_PCT, slice.pcm_pct));
    if (slice.i16_pct >= 0) void'(ez_model_set(EZ_G_I16_PCT, slice.i16_pct));
    if (slice.t8x8_pct >= 0) void'(ez_model_set(EZ_G_T8X8_PCT, slice.t8x8_pct));
    if (slice.level_limit_pct >= 0)
      void'(ez_model_set(EZ_G_LEVEL_LIMIT_PCT, slice.level_limit_pct));
    if (slice.qpd_pct >= 0) void'(ez_model_set(EZ_G_QPD_PCT, slice.qpd_pct));
    if (slice.skip_pct >= 0) void'(ez_model_set(EZ_G_SKIP_PCT, slice.skip_pct));
    if (slice.intra_pct >= 0) void'(ez_model_set(EZ_G_INTRA_PCT, slice.intra_pct));
    if (slice.mvd_limit_pct >= 0) void'(ez_model_set(EZ_G_MVD_LIMIT_PCT, slice.mvd_limit_pct));
    void'(ez_model_set(EZ_G_HEAVY, slice.heavy));
    void'(ez_model_set(EZ_G_PCM_ALIGN_RANDOM, slice.pcm_align_random));
    if (slice.interlaced()) model_interlaced(slice);
    if (slice.chroma > 1 || slice.depth_luma != 0 || slice.depth_chroma != 0) model_format(slice);
  endfunction

  // A model without the parameters of 4:2:2 and 4:4:4 coding refuses them, and the test fails.
  function void model_format(ez_slice slice);
    int refused = 0;
    refused += ez_model_set(EZ_P_DEPTH_LUMA, slice.depth_luma) != 0;
    refused += ez_model_set(EZ_P_DEPTH_CHROMA, slice.depth_chroma) != 0;
    if (refused > 0) ez_log::error("the reference model takes no depths");
  endfunction

  // Wide records hold 32-bit levels and 16-bit PCM samples.
  function bit wide_records(ez_slice slice);
    return slice.depth_luma > 0 || (slice.chroma > 0 && slice.depth_chroma > 0);
  endfunction

  // A model without the interlaced parameters refuses their ids, and the test then fails.
  function void model_interlaced(ez_slice slice);
    int refused = 0;
    refused += ez_model_set(EZ_P_FIELD_PIC, slice.field_pic) != 0;
    refused += ez_model_set(EZ_P_MBAFF, slice.mbaff) != 0;
    refused += ez_model_set(EZ_P_BOTTOM_FIELD, slice.bottom_field) != 0;
    if (slice.field_pct >= 0) refused += ez_model_set(EZ_G_FIELD_PCT, slice.field_pct) != 0;
    refused += ez_model_set(EZ_G_PAIR_ALT, slice.pair_alt) != 0;
    if (refused > 0) ez_log::error("the reference model takes no interlaced parameters");
  endfunction

  function void read_beats(int buffer, ref bit [127:0] beats[$]);
    beats.delete();
    for (int i = 0; i < ez_model_buf_len(buffer); i++) begin
      bit [127:0] beat;
      ez_model_buf_beat(buffer, i, beat);
      beats.push_back(beat);
    end
  endfunction

  function void read_bytes(int buffer, ref byte unsigned bytes[$]);
    bytes.delete();
    for (int i = 0; i < ez_model_buf_len(buffer); i++) bytes.push_back(ez_model_buf_byte(buffer, i));
  endfunction

  function void take_results(ez_job job);
    job.mb_count = ez_model_get(EZ_RES_MB_COUNT);
    job.err_mb = ez_model_get(EZ_RES_ERR_MB);
    job.out_bytes = ez_model_get(EZ_RES_OUT_BYTES);
    job.est_bits = {32'(ez_model_get(EZ_RES_EST_BITS_HI)), 32'(ez_model_get(EZ_RES_EST_BITS))};
    job.bin_count = ez_model_get(EZ_RES_BINS);
    job.data_bits = ez_model_get(EZ_RES_DATA_BITS);
    first_mb_bins[job] = ez_model_mb_bins(job.decode ? EZ_PATH_DEC : EZ_PATH_ENC, 0);
  endfunction

  function ez_job new_job(string kind, ez_slice slice, bit decode, bit stream);
    ez_job job = new();
    job.name = $sformatf("%s%0d", kind, jobs_made++);
    job.decode = decode;
    job.stream = stream;
    job.tag = next_tag++;
    return job;
  endfunction

  // Generate records, code them with the model and lay the job out in memory.
  function ez_job encode_job(ez_slice slice, bit stream = 0);
    ez_job job = new_job("enc", slice, 0, stream);
    model_setup(slice);
    void'(ez_model_gen_slice(slice.gen_seed));
    void'(ez_model_write_header());
    job.status = ez_model_encode();
    finish_encode_job(job, slice);
    return job;
  endfunction

  function void finish_encode_job(ez_job job, ez_slice slice);
    job.base = $sformatf("%s/%s_s%0d_%s", sb.out_dir, test_name, seed, job.name);
    for (int i = 0; i < job.base.len(); i++) if (job.base[i] == "/" && i > sb.out_dir.len()) job.base[i] = "_";
    if (job.write_out) void'(ez_model_save_params({job.base, ".params"}));
    take_results(job);
    ez_model_get_desc(job.desc);
    read_beats(EZ_BUF_REC, job.records);
    if (job.write_out && (slice.depth_luma != 0 || slice.depth_chroma != 0)) mark_pcm(job);
    read_bytes(EZ_BUF_HDR, job.header);
    read_bytes(EZ_BUF_NAL, job.expect_bytes);
    void'(ez_model_write_ps());
    read_bytes(EZ_BUF_PS, job.parameter_sets);
    if (job.status != EZ_ST_OK) job.expect_bytes.delete();
    take_banks(job, EZ_PATH_ENC);
    place_job(job, slice);
  endfunction

  // The ffmpeg check wraps a slice of other depths at a depth that ffmpeg decodes, which only
  // I_PCM samples notice, so a slice with them is marked by a file beside its NAL unit.
  function void mark_pcm(ez_job job);
    int pcm_type;
    case (ez_model_get(EZ_P_SLICE_TYPE))
      EZ_SLICE_P: pcm_type = 30;
      EZ_SLICE_B: pcm_type = 48;
      default: pcm_type = 25;
    endcase
    for (int k = 0; k < ez_model_get(EZ_RES_MB_COUNT); k++) begin
      int start = ez_model_rec_start(EZ_BUF_REC, k);
      if (start >= 0 && start < job.records.size() &&
          job.records[start][EZ_R_TAG+:4] == EZ_TAG_MB && !job.records[start][EZ_R_SKIP] &&
          job.records[start][EZ_R_MB_TYPE+:6] == pcm_type) begin
        int file = $fopen({job.base, ".pcm"}, "w");
        if (file != 0) $fclose(file);
        return;
      end
    end
  endfunction

  // Encode job for the given records under the slice's parameters and header, for records that the
  // RTL decoded or that a test changed.
  function ez_job records_encode_job(ez_slice slice, input bit [127:0] records[$],
                                     string kind = "again");
    ez_job job = new_job(kind, slice, 0, 0);
    model_setup(slice);
    void'(ez_model_write_header());
    ez_model_buf_clear(EZ_BUF_REC);
    foreach (records[i]) ez_model_buf_push_beat(EZ_BUF_REC, records[i]);
    job.status = ez_model_encode();
    finish_encode_job(job, slice);
    return job;
  endfunction

  // Records or an output buffer that the encoder must refuse: 0 records cut inside a record,
  // 1 an mb_type out of range, 2 out_cap short of the NAL unit.
  function ez_job bad_encode_job(ez_slice slice, bit stream, int kind);
    ez_job job = new_job("encbad", slice, 0, stream);
    int beats;
    model_setup(slice);
    void'(ez_model_gen_slice(slice.gen_seed));
    beats = ez_model_buf_len(EZ_BUF_REC);

    // Draw a slice of one beat again for a cut, since no cut falls inside its record and an empty
    // s_axis packet does not exist (the job would take the next job's packet).
    for (int draw = 0; kind == 0 && beats < 2; draw++) begin
      if (draw == 16) begin
        ez_log::error($sformatf("%s: no slice of two beats to cut", job.name));
        break;
      end
      slice.gen_seed++;
      model_setup(slice);
      void'(ez_model_gen_slice(slice.gen_seed));
      beats = ez_model_buf_len(EZ_BUF_REC);
    end
    void'(ez_model_write_header());
    case (kind)
      0: ez_model_buf_truncate(EZ_BUF_REC, $urandom_range(beats - 1, 1));
      1: begin
        int k = $urandom_range(ez_model_get(EZ_RES_MB_COUNT) - 1);
        int start = ez_model_rec_start(EZ_BUF_REC, k);
        bit [127:0] header;
        ez_model_buf_beat(EZ_BUF_REC, start, header);
        header[EZ_R_MB_TYPE+:6] = 6'd26 + $urandom_range(37);
        ez_model_buf_set_beat(EZ_BUF_REC, start, header);
      end
      default: begin
        void'(ez_model_encode());
        slice.out_cap = $urandom_range(ez_model_buf_len(EZ_BUF_NAL) - 1, 16);
        void'(ez_model_set(EZ_P_OUT_CAP, slice.out_cap));
      end
    endcase
    job.name = {job.name, kind == 0 ? "_short" : kind == 1 ? "_mb_type" : "_overflow"};
    job.write_out = 0;
    job.status = ez_model_encode();
    finish_encode_job(job, slice);
    return job;
  endfunction

  // Encode a slice with the model, optionally damage the NAL unit, and decode it with the model.
  function ez_job decode_job(ez_slice slice, bit stream = 0, int corrupt_bytes = 0,
                             int truncate_to = -1);
    ez_job job = new_job("dec", slice, 1, stream);
    model_setup(slice);
    void'(ez_model_gen_slice(slice.gen_seed));
    void'(ez_model_write_header());
    void'(ez_model_encode());
    damage_nal(corrupt_bytes, truncate_to);
    finish_decode_job(job, slice);
    return job;
  endfunction

  // Decode job for a NAL unit made elsewhere, the RTL encoder for one.
  function ez_job decode_nal(ez_slice slice, input byte unsigned nal[$], bit stream = 0);
    ez_job job = new_job("dec", slice, 1, stream);
    model_setup(slice);
    void'(ez_model_write_header());
    ez_model_buf_clear(EZ_BUF_NAL);
    foreach (nal[i]) ez_model_buf_push_byte(EZ_BUF_NAL, nal[i]);
    finish_decode_job(job, slice);
    return job;
  endfunction

  // A NAL unit whose start code or header byte is broken.
  function ez_job damaged_start(ez_slice slice, bit stream = 0, int kind = -1);
    ez_job job = new_job("dec", slice, 1, stream);
    int header_byte = slice.zero_byte ? 4 : 3;
    if (kind < 0) kind = $urandom_range(2);
    job.name = {job.name, kind == 0 ? "_start_code" : kind == 1 ? "_forbidden_bit" : "_nal_type"};
    model_setup(slice);
    void'(ez_model_gen_slice(slice.gen_seed));
    void'(ez_model_write_header());
    void'(ez_model_encode());
    case (kind)
      0: ez_model_buf_set_byte(EZ_BUF_NAL, header_byte - 1, 8'h02);
      1: ez_model_buf_set_byte(EZ_BUF_NAL, header_byte, ez_model_buf_byte(EZ_BUF_NAL, header_byte) | 8'h80);
      default: ez_model_buf_set_byte(EZ_BUF_NAL, header_byte, (ez_model_buf_byte(EZ_BUF_NAL, header_byte) & 8'he0) | 8'h07);
    endcase
    finish_decode_job(job, slice);
    return job;
  endfunction

  function void damage_nal(int corrupt_bytes, int truncate_to);
    int length = ez_model_buf_len(EZ_BUF_NAL);
    int data_start = 8 + ez_model_get(EZ_P_HDR_BITS) / 8;
    if (truncate_to >= 0 && truncate_to < length) ez_model_buf_truncate(EZ_BUF_NAL, truncate_to);
    length = ez_model_buf_len(EZ_BUF_NAL);
    for (int i = 0; i < corrupt_bytes && data_start < length; i++) begin
      int position = $urandom_range(length - 1, data_start);
      ez_model_buf_set_byte(EZ_BUF_NAL, position, ez_model_buf_byte(EZ_BUF_NAL, position) ^
                                                      $urandom_range(255, 1));
    end
  endfunction

  // The NAL unit in the model's buffer is decoded by the model as the hardware will see it.
  function void finish_decode_job(ez_job job, ez_slice slice);
    void'(ez_model_set(EZ_P_STREAM, job.stream));
    if (slice.out_cap >= 0) void'(ez_model_set(EZ_P_OUT_CAP, slice.out_cap));
    job.status = ez_model_decode();
    take_results(job);
    ez_model_get_desc(job.desc);
    read_bytes(EZ_BUF_NAL, job.nal);
    read_beats(EZ_BUF_DEC, job.expect_records);
    read_beats(EZ_BUF_REC, job.records);
    take_banks(job, EZ_PATH_DEC);
    place_job(job, slice);
  endfunction

  // The model's context banks after init and after every MB of the job just coded.
  function void take_banks(ez_job job, int path);
    ez_ctx_track track;
    int count = ez_model_ctx_snapshots(path);
    if (ez_model_get(EZ_P_ENTROPY) != 0 || count == 0) return;
    track = new();
    track.job = job;
    track.slice_type = ez_model_get(EZ_P_SLICE_TYPE);
    track.first_mb = ez_model_get(EZ_P_FIRST_MB);
    if (ez_model_get(EZ_P_MBAFF) == 1) track.first_mb *= 2;
    track.width = ez_model_get(EZ_P_WIDTH);
    for (int k = -1; k < count; k++) begin
      ez_bank bank;
      ez_model_ctx_bank(path, k, bank);
      track.expected.push_back(bank);
    end
    ctx.track_of[job] = track;
  endfunction

  function void place_job(ez_job job, ez_slice slice, longint out_cap = -1);
    bit [39:0] addr;
    longint cap;
    if (!job.decode) begin
      addr = mem.alloc(job.header.size() + 16);
      mem.write_bytes(addr, job.header);
      job.desc[EZ_D_HDR_ADDR+:40] = addr;
      if (!job.stream) begin
        addr = mem.alloc(16 * job.records.size() + 16);
        foreach (job.records[i]) mem.write_line(addr + 16 * i, job.records[i]);
        job.desc[EZ_D_IN_ADDR+:40] = addr;
        job.desc[EZ_D_IN_LEN+:32] = 16 * job.records.size();
      end
      cap = job.expect_bytes.size() + 64;
    end else begin
      addr = mem.alloc(job.nal.size() + 16);
      mem.write_bytes(addr, job.nal);
      job.desc[EZ_D_IN_ADDR+:40] = addr;
      job.desc[EZ_D_IN_LEN+:32] = job.nal.size();
      cap = 16 * job.expect_records.size() + 64;
    end
    if (slice.out_cap >= 0) cap = slice.out_cap;
    if (out_cap >= 0) cap = out_cap;
    addr = mem.alloc(cap + 32);
    mem.fill(addr, cap + 32, 8'ha5);
    mem.allow_writes(addr, cap, $sformatf("output of %s", job.name));
    job.desc[EZ_D_OUT_ADDR+:40] = addr;
    job.desc[EZ_D_OUT_CAP+:32] = cap;
    job.desc[EZ_D_USER_TAG+:32] = job.tag;
  endfunction

  // I_16x16 records built here, without the model, for the encode-decode loop of the RTL.
  function void plain_records(ez_slice slice, ref bit [127:0] records[$]);
    records.delete();
    for (int mb = slice.first_mb; mb < slice.first_mb + slice.mb_count; mb++) begin
      bit [127:0] header = '0;
      bit [127:0] blocks[$];
      int luma_ac = $urandom_range(1);
      int chroma_cbp = slice.chroma ? $urandom_range(2) : 0;
      int block_count = 0;
      if ($urandom_range(99) < 70) block_count += add_block(blocks, 0, 0, 16);
      if (luma_ac)
        for (int b = 0; b < 16; b++) if ($urandom_range(1)) block_count += add_block(blocks, 1, b, 15);
      if (chroma_cbp > 0)
        for (int c = 0; c < 2; c++)
          if ($urandom_range(99) < 70) block_count += add_block(blocks, 3, c, 4);
      if (chroma_cbp == 2)
        for (int b = 0; b < 8; b++) if ($urandom_range(1)) block_count += add_block(blocks, 4, b, 15);
      header[EZ_R_TAG+:4] = EZ_TAG_MB;
      header[EZ_R_MB_ADDR+:18] = mb;
      header[EZ_R_MB_TYPE+:6] = 1 + $urandom_range(3) + 4 * chroma_cbp + 12 * luma_ac;
      header[EZ_R_QP_DELTA+:7] = $urandom_range(4) - 2;
      header[EZ_R_CHROMA_PRED+:2] = slice.chroma ? $urandom_range(3) : 0;
      header[EZ_R_BLOCKS+:6] = block_count;
      records.push_back(header);
      foreach (blocks[i]) records.push_back(blocks[i]);
    end
  endfunction

  function int add_block(ref bit [127:0] beats[$], input int category, int index, int coefficients);
    bit [127:0] block = '0;
    bit [127:0] levels = '0;
    int count = 0;
    while (block[63:0] == 0)
      for (int i = 0; i < coefficients; i++) block[i] = ($urandom_range(99) < 40);
    block[EZ_R_TAG+:4] = EZ_TAG_BLOCK;
    block[EZ_R_CAT+:4] = category;
    block[EZ_R_BLK_IDX+:4] = index;
    beats.push_back(block);
    for (int i = 0; i < coefficients; i++) begin
      int level;
      if (!block[i]) continue;
      level = $urandom_range(30, 1);
      if ($urandom_range(99) < 5) level = $urandom_range(3000, 31);
      if ($urandom_range(1)) level = -level;
      levels[16*(count%8)+:16] = level;
      count++;
      if (count % 8 == 0) begin
        beats.push_back(levels);
        levels = '0;
      end
    end
    if (count % 8 != 0) beats.push_back(levels);
    return 1;
  endfunction

  // An encode job of plain records whose output is checked by decoding it on the RTL.
  function ez_job plain_encode_job(ez_slice slice);
    ez_job job = new_job("plain", slice, 0, 0);
    job.desc = '0;
    job.desc[EZ_D_SLICE_TYPE+:2] = EZ_SLICE_I;
    job.desc[EZ_D_SLICE_QP+:6] = slice.qp;
    job.desc[EZ_D_CHROMA+:2] = slice.chroma;
    job.desc[EZ_D_NAL_REF_IDC+:2] = slice.nal_ref_idc;
    job.desc[EZ_D_IDR] = slice.idr;
    job.desc[EZ_D_ZERO_BYTE] = slice.zero_byte;
    job.desc[EZ_D_WIDTH+:10] = slice.width;
    job.desc[EZ_D_PIC_SIZE+:18] = slice.pic_size();
    job.desc[EZ_D_FIRST_MB+:18] = slice.first_mb;
    job.desc[EZ_D_HDR_BITS+:13] = $urandom_range(60, 1);
    for (int i = 0; i < 8; i++) job.header.push_back($urandom_range(255));
    if (slice.first_mb + slice.mb_count > slice.pic_size())
      slice.mb_count = slice.pic_size() - slice.first_mb;
    plain_records(slice, job.records);
    model_setup(slice);
    ez_model_buf_clear(EZ_BUF_REC);
    foreach (job.records[i]) ez_model_buf_push_beat(EZ_BUF_REC, job.records[i]);
    if (ez_model_check_records() != EZ_ST_OK)
      ez_log::error($sformatf("%s: the model rejects the plain records at MB %0d with status %h",
                              job.name, ez_model_get(EZ_RES_ERR_MB), ez_model_get(EZ_RES_STATUS)));
    job.mb_count = slice.mb_count;
    job.check_fields = 0;
    job.check_data = 0;
    job.expect_bytes.delete();
    place_job(job, slice, 32 * job.records.size() + 64);
    return job;
  endfunction

  // The decode job for what the RTL encoded, expected to give back the source records.
  function ez_job plain_decode_job(ez_job source, bit stream);
    ez_slice slice = new();
    ez_job job = new_job("plain", slice, 1, stream);
    bit [127:0] trailer = '0;
    job.desc = source.desc;
    mem.read_bytes(source.out_addr(), source.completion[EZ_C_OUT_BYTES+:32], job.nal);
    job.expect_records = source.records;
    trailer[EZ_R_TAG+:4] = EZ_TAG_TRAILER;
    trailer[EZ_R_T_MB_COUNT+:18] = source.mb_count;
    job.expect_records.push_back(trailer);
    job.mb_count = source.mb_count;
    job.out_bytes = 16 * job.expect_records.size();
    job.check_fields = 0;
    place_job(job, slice, 16 * job.expect_records.size() + 64);
    return job;
  endfunction

  // FIXTURES
  function void read_manifest(string path, ref string prefixes[$]);
    int file = $fopen(path, "r");
    string line;
    prefixes.delete();
    if (file == 0) begin
      ez_log::error($sformatf("cannot read the fixture list %s", path));
      return;
    end
    while ($fgets(line, file) > 0) begin
      while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == " "))
        line = line.substr(0, line.len() - 2);
      if (line.len() > 0) prefixes.push_back(line);
    end
    $fclose(file);
  endfunction

  function bit load_fixture(string prefix);
    ez_model_init();
    if (ez_model_load_params({prefix, ".params"}) != 0) begin
      ez_log::error($sformatf("cannot load %s.params", prefix));
      return 0;
    end
    if (ez_model_buf_load(EZ_BUF_NAL, {prefix, ".nal"}) <= 0) begin
      ez_log::error($sformatf("cannot load %s.nal", prefix));
      return 0;
    end
    return 1;
  endfunction

  function ez_job fixture_decode_job(string prefix, bit stream);
    ez_slice slice = new();
    ez_job job = new_job("fixture", slice, 1, stream);
    job.name = prefix;
    if (!load_fixture(prefix)) return null;
    finish_decode_job(job, slice);
    return job;
  endfunction

  // Remove the start code, the NAL header byte and the emulation prevention bytes.
  function void nal_to_rbsp(input byte unsigned nal[$], ref byte unsigned rbsp[$]);
    int i = 0;
    int zeros = 0;
    rbsp.delete();
    while (i + 2 < nal.size() && !(nal[i] == 0 && nal[i+1] == 0 && nal[i+2] == 1)) i++;
    for (i = i + 4; i < nal.size(); i++) begin
      if (zeros >= 2 && nal[i] == 8'h03) begin
        zeros = 0;
        continue;
      end
      rbsp.push_back(nal[i]);
      zeros = (nal[i] == 0) ? zeros + 1 : 0;
    end
  endfunction

  // Encode job for records the RTL decoded from a fixture, with the fixture's own header bits.
  function ez_job fixture_encode_job(string prefix, input bit [127:0] records[$]);
    ez_slice slice = new();
    ez_job job = new_job("reencode", slice, 0, 0);
    byte unsigned rbsp[$];
    int header_bits;
    job.name = {prefix, "_reencode"};
    job.write_out = 0;
    if (!load_fixture(prefix)) return null;
    read_bytes(EZ_BUF_NAL, job.nal);
    nal_to_rbsp(job.nal, rbsp);
    header_bits = ez_model_get(EZ_P_HDR_BITS);
    ez_model_buf_clear(EZ_BUF_HDR);
    for (int i = 0; i < (header_bits + 7) / 8; i++) ez_model_buf_push_byte(EZ_BUF_HDR, rbsp[i]);
    ez_model_buf_clear(EZ_BUF_REC);
    foreach (records[i]) ez_model_buf_push_beat(EZ_BUF_REC, records[i]);
    job.status = ez_model_encode();
    finish_encode_job(job, slice);
    return job;
  endfunction

  // A job whose descriptor fails the range check; it never touches its buffers.
  function ez_job bad_job(int flaw, bit decode);
    ez_slice slice = new();
    ez_job job = new_job("bad", slice, decode, 0);
    model_setup(slice);
    void'(ez_model_write_header());
    ez_model_get_desc(job.desc);
    job.desc[EZ_D_HDR_ADDR+:40] = mem.alloc(64);
    job.desc[EZ_D_IN_ADDR+:40] = mem.alloc(64);
    job.desc[EZ_D_IN_LEN+:32] = 64;
    job.desc[EZ_D_OUT_ADDR+:40] = mem.alloc(64);
    job.desc[EZ_D_OUT_CAP+:32] = 64;
    job.desc[EZ_D_USER_TAG+:32] = job.tag;
    case (flaw)
      0: job.desc[EZ_D_SLICE_TYPE+:2] = 2'd3;
      1: if ($urandom_range(1)) job.desc[EZ_D_DEPTH_LUMA+:EZ_DEPTH_W] = 3'd7;
         else job.desc[EZ_D_DEPTH_CHROMA+:EZ_DEPTH_W] = 3'd7;
      2: job.desc[EZ_D_WIDTH+:10] = 10'd0;
      3: job.desc[EZ_D_WIDTH+:10] = 10'd513 + $urandom_range(510);
      4: job.desc[EZ_D_FIRST_MB+:18] = job.desc[EZ_D_PIC_SIZE+:18] + $urandom_range(3);
      5: if (decode) job.desc[EZ_D_IN_LEN+:32] = 0;
         else job.desc[EZ_D_HDR_BITS+:13] = 0;
      default: job.desc[EZ_D_IN_LEN+:32] = 0;
    endcase
    job.status = EZ_ST_DESC_ERR;
    job.check_data = 0;
    return job;
  endfunction

  // JOB POSTING
  function ez_packet record_packet(ez_job job);
    ez_packet packet = new();
    packet.tid = job.queue;
    packet.beats = job.records;
    return packet;
  endfunction

  task post(int q, ez_job job, bit write_tail = 1);
    host.post(q, job, write_tail);
    posted.push_back(job);
    if (!job.decode && job.stream) begin
      packet_of[job] = record_packet(job);
      source.send(packet_of[job]);
    end
  endtask

  task wait_done(int max_cycles = 200000);
    int waited = 0;
    while (sb.outstanding() > 0 && waited < max_cycles) begin
      @(posedge ctl.clk);
      waited++;
    end
    if (sb.outstanding() > 0) begin
      ez_log::error($sformatf("%0d jobs outstanding after %0d cycles", sb.outstanding(),
                              max_cycles));
      dump_state();
      finish();
      $display("TEST FAILED");
      $fatal(1, "stalled");
    end
    repeat (host.poll_interval + 100) @(posedge ctl.clk);
  endtask

  task dump_state();
    bit [31:0] value;
    bit [31:0] values[6];
    host.read(EZ_REG_ENC_STATUS, value);
    $display("ENC_STATUS %h", value);
    host.read(EZ_REG_DEC_STATUS, value);
    $display("DEC_STATUS %h", value);
    for (int q = 0; q < 16; q++) begin
      if (host.queues[q].desc_log2 == 0) continue;
      host.qread(q, EZ_QREG_CFG, values[0]);
      host.qread(q, EZ_QREG_STATUS, values[1]);
      host.qread(q, EZ_QREG_DESC_HEAD, values[2]);
      host.qread(q, EZ_QREG_CPL_TAIL, values[3]);
      host.qread(q, EZ_QREG_ERR, values[4]);
      host.qread(q, EZ_QREG_DROP_COUNT, values[5]);
      $display("queue %0d: CFG %h STATUS %h DESC_HEAD %0d DESC_TAIL %0d CPL_TAIL %0d ERR %h DROP %0d, %0d jobs waiting",
               q, values[0], values[1], values[2], host.queues[q].tail, values[3], values[4],
               values[5], sb.pending[q].size());
    end
  endtask

  // PORT PROBES
  function realtime input_start(ez_job job);
    if (!job.decode && job.stream) begin
      if (!packet_of.exists(job) || !source.first_taken.exists(packet_of[job])) return -1.0;
      return source.first_taken[packet_of[job]];
    end
    return mem.first_read(job.in_addr());
  endfunction

  // Packets of one queue and slot arrive in the order their jobs were posted.
  function int packet_turn(ez_job job);
    int turn = 0;
    foreach (posted[i]) begin
      if (posted[i] == job) break;
      if (posted[i].decode && posted[i].stream && posted[i].queue == job.queue &&
          posted[i].index == job.index)
        turn++;
    end
    return turn;
  endfunction

  function realtime output_first(ez_job job);
    int key = sink.packet_key(job.queue, job.index);
    int turn = packet_turn(job);
    if (job.decode && job.stream)
      return sink.packet_first.exists(key) && turn < sink.packet_first[key].size() ?
          sink.packet_first[key][turn] : -1.0;
    return mem.line_written(job.out_addr());
  endfunction

  function realtime output_last(ez_job job);
    int key = sink.packet_key(job.queue, job.index);
    int turn = packet_turn(job);
    if (job.decode && job.stream)
      return sink.packet_last.exists(key) && turn < sink.packet_last[key].size() ?
          sink.packet_last[key][turn] : -1.0;
    if (job.decode) return mem.line_written(job.out_addr() + 16 * job.expect_records.size() - 16);
    return mem.line_written(job.out_addr() + job.expect_bytes.size() - 1);
  endfunction

  // Last output beat of the latest slice on the same path to end before this one, or -1.
  function realtime previous_end(ez_job job);
    realtime stop = output_last(job);
    realtime latest = -1.0;
    foreach (posted[i]) begin
      realtime other;
      if (posted[i] == job || posted[i].decode != job.decode) continue;
      other = output_last(posted[i]);
      if (other >= 0 && other < stop && other > latest) latest = other;
    end
    return latest;
  endfunction

  // The lookahead reads a slice's input while the slice before it is still being coded, so the
  // window opens at the later of the first input beat and the cycle after that slice's last
  // output beat.
  function realtime window_start(ez_job job);
    realtime start = input_start(job);
    realtime previous = previous_end(job);
    if (start >= 0 && previous >= 0 && previous + period > start) start = previous + period;
    return start;
  endfunction

  function real to_cycles(realtime span);
    return $floor(span / period + 0.5);
  endfunction

  // Cycles of the job's window up to its last output beat, both counted, or -1.
  function real port_cycles(ez_job job);
    realtime start = window_start(job);
    realtime stop = output_last(job);
    if (start < 0 || stop < start || period <= 0) return -1.0;
    return to_cycles(stop - start) + 1.0;
  endfunction

  // Jobs that completed OK with both ends of their output seen, in output order.
  function void output_order(ez_job jobs[$], ref ez_job done[$]);
    done.delete();
    foreach (jobs[i])
      if (jobs[i].done && jobs[i].completion[7:0] == EZ_ST_OK && output_first(jobs[i]) >= 0 &&
          output_last(jobs[i]) >= 0)
        done.push_back(jobs[i]);
    done.sort(job) with (output_first(job));
  endfunction

  // CODER PROBES
  // Runs that coded at least one bin or element on one engine, in time order. The CABAC and CAVLC
  // coders of an engine take its jobs one after the other, so their runs are merged.
  function void coder_runs(bit decode, ref ez_bin_run runs[$]);
    runs.delete();
    for (int path = decode ? 2 : 0; path < (decode ? 4 : 2); path++) begin
      ez_bin_run all[$] = ez_bin_log::runs[path];
      foreach (all[i]) if (all[i].count > 0) runs.push_back(all[i]);
    end
    runs.sort(run) with (run.first);
  endfunction

  // Each run is given to a job by order. The engine's jobs are the posted jobs of its direction
  // that completed OK, taken in the order of their first output beat at the ports. A run must lie
  // between its job's first input beat and last output beat, or the attribution fails.
  function bit attribute_runs(bit decode, ref ez_bin_run run_of[ez_job]);
    ez_job mine[$];
    ez_job order[$];
    ez_bin_run runs[$];
    run_of.delete();
    foreach (posted[i]) if (posted[i].decode == decode) mine.push_back(posted[i]);
    output_order(mine, order);
    coder_runs(decode, runs);
    if (runs.size() != order.size()) begin
      ez_log::error($sformatf("%s coder probes saw %0d slices with bins, the ports %0d finished slices",
                              decode ? "decode" : "encode", runs.size(), order.size()));
      return 0;
    end
    foreach (order[i]) begin
      realtime start = input_start(order[i]);
      if (start < 0 || runs[i].first < start || runs[i].last > output_last(order[i])) begin
        ez_log::error($sformatf("%s: the coder run of %0d bins from %0.0f to %0.0f ns lies outside its ports' window",
                                order[i].name, runs[i].count, runs[i].first, runs[i].last));
        return 0;
      end
      run_of[order[i]] = runs[i];
    end
    return 1;
  endfunction

  // Cycles from the last bin of each slice to the first bin of the next slice on the same engine,
  // for slices of different queues. A job's first output beat follows its first input beat by a
  // latency that is reported beside the gaps.
  function void coder_gaps(string label, ez_job jobs[$], ref real gaps[$]);
    ez_bin_run run_of[ez_job];
    ez_job done[$];
    real latency_max = 0.0;
    gaps.delete();
    if (jobs.size() == 0) return;
    if (!attribute_runs(jobs[0].decode, run_of)) return;
    output_order(jobs, done);
    for (int i = 0; i < done.size(); i++) begin
      real latency = to_cycles(output_first(done[i]) - input_start(done[i]));
      if (latency > latency_max) latency_max = latency;
      if (i == 0 || done[i].queue == done[i-1].queue) continue;
      gaps.push_back(to_cycles(run_of[done[i]].first - run_of[done[i-1]].last));
      $display("GAP %s %s q%0d->q%0d: %0.0f cycles from the last bin to the first, %0d bins or elements, first output %0.0f cycles after the first input beat",
               label, done[i].name, done[i-1].queue, done[i].queue, gaps[$], run_of[done[i]].count,
               latency);
    end
    $display("METRIC %s_first_output_cycles_max %0.0f", label, latency_max);
  endfunction

  // Read latency of the gap and throughput tests, which +READ_LATENCY sets to one value.
  function void read_latency(int low, int high);
    int fixed;
    mem.read_latency_min = low;
    mem.read_latency_max = high;
    if ($value$plusargs("READ_LATENCY=%d", fixed)) begin
      mem.read_latency_min = fixed;
      mem.read_latency_max = fixed;
    end
  endfunction

  // PORT TRACE OF A GAP
  // Cycles after the last output beat of the slice before, at which the next slice's beats
  // cross the ports.
  function real after(realtime moment, realtime origin);
    return moment < 0 ? -1.0 : to_cycles(moment - origin);
  endfunction

  function void trace_gaps(string label, ez_job jobs[$]);
    ez_job done[$];
    output_order(jobs, done);
    for (int i = 1; i < done.size(); i++) begin
      ez_job job = done[i];
      realtime origin = output_last(done[i-1]);
      int size = job.decode ? 16 * job.expect_records.size() : job.expect_bytes.size();
      string line;
      if (job.queue == done[i-1].queue) continue;
      line = $sformatf("PORTS %s %s q%0d->q%0d: first output beat %0.0f, first input beat %0.0f", label, job.name,
                       done[i-1].queue, job.queue, after(output_first(job), origin),
                       after(input_start(job), origin));
      if (!(job.decode && job.stream))
        line = {line, $sformatf(", first AW %0.0f of %0d beats",
                                after(mem.burst_taken(job.out_addr()), origin),
                                mem.burst_beats(job.out_addr()))};
      line = {line, $sformatf(", last output beat %0.0f, %0d output bytes, %0d MBs, %0d bins",
                              after(output_last(job), origin), size, job.mb_count,
                              job.bin_count)};
      line = {line, $sformatf(", %0d in MB 0",
                              first_mb_bins.exists(job) ? first_mb_bins[job] : -1)};
      $display("%s", line);
    end
  endfunction

  // Slices of a libx264 stream split by the fixture step, by slice type.
  function void fixture_slices(string stream, int slice_type, ref string prefixes[$]);
    string manifest = "build/tb/fixtures/manifest.txt";
    string dir;
    int cut = 0;
    void'($value$plusargs("FIXTURES=%s", manifest));
    for (int i = 0; i < manifest.len(); i++) if (manifest[i] == "/") cut = i;
    dir = manifest.substr(0, cut - 1);
    for (int n = 0; n < 100; n++) begin
      string prefix = $sformatf("%s/%s/slice_%04d", dir, stream, n);
      int file = $fopen({prefix, ".params"}, "r");
      if (file == 0) break;
      $fclose(file);
      ez_model_init();
      if (ez_model_load_params({prefix, ".params"}) == 0 &&
          ez_model_get(EZ_P_SLICE_TYPE) == slice_type)
        prefixes.push_back(prefix);
    end
  endfunction

  // END OF TEST
  task finish();
    host.stop_collect();
    sb.final_check();
    ctx.final_check();
    sink.check_idle();
    host.check_irq_counts();
    $display("IRQ_STATUS bits seen: %h", host.irq_status_seen);
    mem.report();
    $display("s_axis: %0d packets, %0d beats sent; m_axis: %0d packets, %0d beats taken",
             source.packets_sent, source.beats_sent, sink.packets_taken, sink.beats_taken);
  endtask
endclass
