// AXI bursts seen at m_axi, and the ring spans that ID 0 may touch after a ring is resized.
class ez_burst_log;
  typedef struct {
    bit write;
    bit [3:0] id;
    bit [39:0] low;
    bit [39:0] high;  // exclusive
    longint cycle;
  } burst_t;

  typedef struct {
    bit write;
    bit [39:0] low;
    bit [39:0] old_high;
    bit [39:0] new_high;
    string name;
  } window_t;

  ez_env env;
  burst_t bursts[$];
  window_t windows[$];
  int outside;

  function new(ez_env env);
    this.env = env;
  endfunction

  task run();
    virtual ez_axi_if axi = env.mem.vif;
    forever begin
      @(posedge env.ctl.clk);
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1) note(0, axi.arid, axi.araddr, axi.arlen);
      if (axi.awvalid === 1'b1 && axi.awready === 1'b1) note(1, axi.awid, axi.awaddr, axi.awlen);
    end
  endtask

  // A ring that shrank from old_bytes to new_bytes at the same base
  function void watch(bit write, bit [39:0] base, longint old_bytes, longint new_bytes, string name);
    window_t window;
    window.write = write;
    window.low = base;
    window.old_high = base + old_bytes;
    window.new_high = base + new_bytes;
    window.name = name;
    windows.push_back(window);
  endfunction

  function void note(bit write, bit [3:0] id, bit [39:0] addr, bit [7:0] len);
    burst_t burst;
    burst.write = write;
    burst.id = id;
    burst.low = addr;
    burst.high = addr + 16 * (len + 1);
    burst.cycle = env.mem.cycle;
    bursts.push_back(burst);
    if (id != 4'd0) return;
    foreach (windows[i])
      if (windows[i].write == write && burst.low < windows[i].old_high &&
          burst.high > windows[i].low && burst.high > windows[i].new_high) begin
        outside++;
        ez_log::error($sformatf("m_axi: %s of %0d bytes at %h, %0d bytes past the start of the %s",
                                write ? "write" : "read", burst.high - burst.low, burst.low,
                                burst.low - windows[i].low, windows[i].name));
      end
  endfunction

  // Bursts of one direction that overlap [low, low + size)
  function int touching(bit write, bit [39:0] low, longint size);
    int count = 0;
    foreach (bursts[i])
      if (bursts[i].write == write && bursts[i].low < low + size && bursts[i].high > low) count++;
    return count;
  endfunction
endclass

// RING RESIZE
// An encode and a decode queue run 12 one-MB jobs in 16-entry rings, are resized to 4 entries with
// nothing posted and enabled again. Nothing may be picked, the four indices must read 0, and later
// jobs must run with every descriptor read and completion write inside the new rings.
class ez_test_ring_resize extends ez_test;
  int queues[2] = '{7, 12};
  int jobs_before = 12;
  int old_log2 = 4;
  int new_log2 = 2;
  ez_burst_log bursts;

  function new(ez_env env);
    super.new(env);
  endfunction

  task check_indices(int q, int expected, string when);
    expect_qreg(q, EZ_QREG_DESC_HEAD, expected, $sformatf("queue %0d DESC_HEAD %s", q, when));
    expect_qreg(q, EZ_QREG_DESC_TAIL, expected, $sformatf("queue %0d DESC_TAIL %s", q, when));
    expect_qreg(q, EZ_QREG_CPL_TAIL, expected, $sformatf("queue %0d CPL_TAIL %s", q, when));
    expect_qreg(q, EZ_QREG_CPL_HEAD, expected, $sformatf("queue %0d CPL_HEAD %s", q, when));
  endtask

  // The host writes the tail and completion head modulo the new size, as a driver that keeps
  // its own counts would, and the size writes must leave both rings at index 0.
  task resize(int q);
    ez_queue state = env.host.queues[q];
    env.host.disable_queue(q);
    bursts.watch(0, state.desc_base, 64 << old_log2, 64 << new_log2,
                 $sformatf("descriptor ring of queue %0d", q));
    bursts.watch(1, state.cpl_base, 32 << old_log2, 32 << new_log2,
                 $sformatf("completion ring of queue %0d", q));
    env.host.qwrite(q, EZ_QREG_DESC_SIZE, new_log2);
    env.host.qwrite(q, EZ_QREG_CPL_SIZE, new_log2);
    state.desc_log2 = new_log2;
    state.cpl_log2 = new_log2;
    state.tail = jobs_before % state.desc_size();
    state.cpl_head = jobs_before % state.cpl_size();
    env.host.qwrite(q, EZ_QREG_DESC_TAIL, state.tail);
    env.host.qwrite(q, EZ_QREG_CPL_HEAD, state.cpl_head);
    env.host.enable_queue(q);
  endtask

  // STATUS bits 2 and 3 show a job of the queue running or held as the lookahead.
  task expect_idle(int cycles);
    bit [31:0] status;
    for (int waited = 0; waited < cycles; waited += 20) begin
      foreach (queues[k]) begin
        env.host.qread(queues[k], EZ_QREG_STATUS, status);
        if (status[3:2] != 0) begin
          ez_log::error($sformatf("queue %0d: STATUS %h with an empty ring, %0d cycles after the enable",
                                  queues[k], status, waited));
          return;
        end
      end
      env.wait_cycles(20);
    end
  endtask

  virtual task body();
    bit [31:0] value;
    bursts = new(env);
    fork
      bursts.run();
    join_none
    foreach (queues[k]) env.host.setup_queue(queues[k], k == 1, 0, 0, 1, old_log2, old_log2);
    for (int i = 0; i < jobs_before; i++) foreach (queues[k]) env.post(queues[k], small_job(k == 1, 0, 1));
    env.wait_done(max_cycles);
    foreach (queues[k]) check_indices(queues[k], jobs_before, "after the first jobs");

    // resize with the collector stopped, so that it never reads a ring half changed
    env.host.stop_collect();
    foreach (queues[k]) resize(queues[k]);
    fork
      env.host.collect();
    join_none
    expect_idle(4000);
    foreach (queues[k]) check_indices(queues[k], 0, "after the resize");

    // two laps of the new rings
    for (int i = 0; i < 2 << new_log2; i++) foreach (queues[k]) env.post(queues[k], small_job(k == 1, 0, 2));
    env.wait_done(max_cycles);
    foreach (queues[k]) check_indices(queues[k], 0, "after two laps of the new rings");

    // size writes to an enabled queue are ignored and leave its indices
    foreach (queues[k]) env.post(queues[k], small_job(k == 1, 0, 1));
    env.wait_done(max_cycles);
    foreach (queues[k]) begin
      env.host.qwrite(queues[k], EZ_QREG_DESC_SIZE, old_log2);
      env.host.qwrite(queues[k], EZ_QREG_CPL_SIZE, old_log2);
      expect_reg(env.host.qreg(queues[k], EZ_QREG_DESC_SIZE), new_log2, 32'hf,
                 "DESC_SIZE written while enabled");
      expect_reg(env.host.qreg(queues[k], EZ_QREG_CPL_SIZE), new_log2, 32'hf,
                 "CPL_SIZE written while enabled");
      check_indices(queues[k], 1, "after size writes to the enabled queue");
    end
    foreach (queues[k]) env.post(queues[k], small_job(k == 1, 0, 1));
    env.wait_done(max_cycles);
    $display("ring_resize: %0d ID 0 bursts outside the new rings", bursts.outside);
  endtask
endclass

// MISSING 8x8 BLOCK
// Records with transform_size_8x8_flag and a luma CBP bit but no 8x8 block for it. In a CABAC
// slice outside 4:4:4 the record is ENC_RECORD at its MB, in 4:4:4 the block is coded with its
// coded_block_flag and in CAVLC as four empty 4x4 blocks. The first job after reset is the
// 4:2:0 B record that once hung the encode engine. Every record job is followed by a good job on
// the same queue and on a second one, which must both run.
class ez_test_missing_8x8 extends ez_test;
  bit stream = !$test$plusargs("DRAM");
  int record_q = 3;
  int other_q = 5;
  int wait_max = 100000;
  int model_errors;
  int chroma_ac[5] = '{0, 1, 2, 3, 6};

  function new(ez_env env);
    super.new(env);
  endfunction

  // RECORDS
  function bit [127:0] block_beat(int category, int index, bit [63:0] significance);
    bit [127:0] beat = '0;
    beat[EZ_R_SIGMAP+:64] = significance;
    beat[EZ_R_TAG+:4] = EZ_TAG_BLOCK;
    beat[EZ_R_CAT+:4] = category;
    beat[EZ_R_BLK_IDX+:4] = index;
    return beat;
  endfunction

  // The one-level chroma DC block of the first case, level 3 at coefficient 0
  function int dc_block(ref bit [127:0] beats[$]);
    bit [127:0] levels = '0;
    beats.push_back(block_beat(EZ_CAT_CHROMA_DC, 0, 64'd1));
    levels[15:0] = 16'sd3;
    beats.push_back(levels);
    return 1;
  endfunction

  // An MB with the 8x8 transform. present holds one bit per 8x8 block, luma in [3:0] and in
  // 4:4:4 Cb in [7:4] and Cr in [11:8], and a block is written when its CBP bit is set too.
  // Chroma AC blocks 0 to 3 and 6 follow a chroma CBP of 2.
  function void t8x8_mb(ref bit [127:0] records[$], input ez_slice slice, int mb, int cbp_luma,
                        bit [11:0] present, int cbp_chroma);
    bit [127:0] header = '0;
    bit [127:0] blocks[$];
    bit [127:0] beat;
    int count = 0;
    int components = slice.chroma == 3 ? 3 : 1;
    int categories[3] = '{EZ_CAT_LUMA_8X8, EZ_CAT_CB_8X8, EZ_CAT_CR_8X8};
    for (int c = 0; c < components; c++)
      for (int b = 0; b < 4; b++)
        if (cbp_luma[b] && present[4*c+b]) count += env.add_block(blocks, categories[c], b, 64);
    if (slice.chroma inside {1, 2} && cbp_chroma > 0) count += dc_block(blocks);
    if (slice.chroma == 1 && cbp_chroma == 2)
      foreach (chroma_ac[i]) count += env.add_block(blocks, EZ_CAT_CHROMA_AC, chroma_ac[i], 15);

    header[EZ_R_TAG+:4] = EZ_TAG_MB;
    header[EZ_R_MB_ADDR+:18] = mb;
    header[EZ_R_MB_TYPE+:6] = slice.slice_type == EZ_SLICE_B ? 2 : 0;
    header[EZ_R_T8X8] = 1'b1;
    header[EZ_R_CBP+:6] = {slice.chroma inside {1, 2} ? cbp_chroma[1:0] : 2'd0, cbp_luma[3:0]};
    header[EZ_R_QP_DELTA+:7] = 7'sd2;
    header[EZ_R_BLOCKS+:6] = count;
    records.push_back(header);

    // I_8x8 predicts every block from its flag, the inter types carry one mvd pair
    beat = '0;
    if (slice.slice_type == EZ_SLICE_I) begin
      for (int b = 0; b < 4; b++) beat[4*b+3] = 1'b1;
      beat[EZ_R_TAG+:4] = EZ_TAG_INTRA;
      records.push_back(beat);
    end else begin
      beat[EZ_R_TAG+:4] = EZ_TAG_INTER;
      records.push_back(beat);
      beat = '0;
      beat[15:0] = 16'sd3;
      beat[31:16] = -16'sd2;
      records.push_back(beat);
    end
    foreach (blocks[i]) records.push_back(blocks[i]);
  endfunction

  // A skipped MB, or in an I slice an I_16x16 MB with no block
  function void plain_mb(ref bit [127:0] records[$], input ez_slice slice, int mb);
    bit [127:0] header = '0;
    header[EZ_R_TAG+:4] = EZ_TAG_MB;
    header[EZ_R_MB_ADDR+:18] = mb;
    if (slice.slice_type == EZ_SLICE_I) header[EZ_R_MB_TYPE+:6] = 1;
    else header[EZ_R_SKIP] = 1'b1;
    records.push_back(header);
  endfunction

  // SLICES
  // One column of two MBs, as in the first case
  function ez_slice column_slice(int slice_type, int chroma, bit cavlc);
    ez_slice slice = new();
    slice.entropy = cavlc;
    slice.slice_type = slice_type;
    slice.init_idc = slice_type == EZ_SLICE_I ? 0 : 1;
    slice.qp = 20;
    slice.chroma = chroma;
    slice.t8x8 = 1;
    slice.direct8x8 = 0;
    slice.width = 1;
    slice.height = 2;
    slice.first_mb = 0;
    slice.mb_count = 2;
    slice.idr = slice_type == EZ_SLICE_I;
    slice.gen_seed = $urandom;
    return slice;
  endfunction

  // The model codes the records, and its outcome must be the one the specification gives.
  function ez_job record_job(ez_slice slice, bit [127:0] records[$], string label);
    ez_job job = env.new_job({"m8x8_", label, "_"}, slice, 0, stream);
    bit [7:0] expected = (slice.entropy || slice.chroma == 3) ? EZ_ST_OK : EZ_ST_ENC_RECORD;
    env.model_setup(slice);
    void'(ez_model_write_header());
    ez_model_buf_clear(EZ_BUF_REC);
    foreach (records[i]) ez_model_buf_push_beat(EZ_BUF_REC, records[i]);
    job.status = ez_model_encode();
    env.finish_encode_job(job, slice);
    if (job.status != expected || (expected != EZ_ST_OK && (job.err_mb != 0 || job.mb_count != 0))) begin
      model_errors++;
      ez_log::error($sformatf("%s: the model gives status %h, err_mb %0d, mb_count %0d, the specification %h, 0, %0d",
                              job.name, job.status, job.err_mb, job.mb_count, expected,
                              expected == EZ_ST_OK ? 2 : 0));
    end
    return job;
  endfunction

  // The case as reported: B_L1_16x16, CBP 40, chroma blocks after the missing luma block
  function ez_job first_case();
    ez_slice slice = column_slice(EZ_SLICE_B, 1, 0);
    bit [127:0] records[$];
    t8x8_mb(records, slice, 0, 4'b1000, '0, 2);
    plain_mb(records, slice, 1);
    return record_job(slice, records, "b420");
  endfunction

  // A random missing block in a random slice type, with every other coded block present
  function ez_job random_case(int chroma, bit cavlc);
    ez_slice slice = column_slice($urandom_range(2), chroma, cavlc);
    bit [127:0] records[$];
    int cbp_luma = $urandom_range(15, 1);
    bit [11:0] present = '1;
    int missing;
    string label;
    do missing = $urandom_range(4 * (chroma == 3 ? 3 : 1) - 1); while (!cbp_luma[missing%4]);
    present[missing] = 1'b0;
    t8x8_mb(records, slice, 0, cbp_luma, present, chroma == 1 ? $urandom_range(2) : 0);
    plain_mb(records, slice, 1);
    label = $sformatf("%s%s_%s%0d", cavlc ? "cavlc_" : "", chroma == 3 ? "444" : "420",
                      missing / 4 == 0 ? "y" : missing / 4 == 1 ? "cb" : "cr", missing % 4);
    return record_job(slice, records, label);
  endfunction

  task post_pair(ez_job job);
    env.post(record_q, job);
    env.post(record_q, small_job(0, stream));
    env.post(other_q, small_job(0, 0));
  endtask

  virtual task body();
    ez_job first;
    env.host.setup_queue(record_q, 0, stream, 0, 1, 4, 4);
    env.host.setup_queue(other_q, 0, 0, 0, 1, 4, 4);

    // first job after reset, then its successors
    first = first_case();
    env.post(record_q, first);
    env.post(record_q, small_job(0, stream));
    env.post(other_q, small_job(0, 0));
    env.wait_done(wait_max);

    // the same rule in other slice types, blocks and formats
    for (int i = 0; i < 4; i++) post_pair(random_case(1, 0));
    for (int i = 0; i < 3; i++) post_pair(random_case(3, 0));
    for (int i = 0; i < 2; i++) post_pair(random_case(1, 1));
    post_pair(first_case());
    env.wait_done(wait_max);
    expect_reg(EZ_REG_ENC_STATUS, 0, 32'h3, "ENC_STATUS after the last job");
  endtask
endclass

// RATE TAG OF THE INITIALIZED BANK
// CABAC encode slices from first_mb_in_slice 1 in MBAFF frames, field pictures and progressive
// frames. The tag of the initialized bank must name the slice's first MB, which is MB 2 in an
// MBAFF frame, and every MB snapshot the MB after it.
class ez_test_rate_first_mb extends ez_test_rate_query;
  int q = 3;

  function new(ez_env env);
    super.new(env);
  endfunction

  // Kind 0 progressive, 1 MBAFF, 2 field
  function ez_slice tag_slice(int kind, int slice_type);
    ez_slice slice = new();
    slice.gen_seed = $urandom;
    slice.slice_type = slice_type;
    slice.init_idc = $urandom_range(2);
    slice.qp = $urandom_range(40, 16);
    slice.chroma = $urandom_range(1);
    slice.t8x8 = $urandom_range(1);
    slice.direct8x8 = 1;
    slice.idr = slice_type == EZ_SLICE_I;
    slice.nref0 = slice_type != EZ_SLICE_I ? $urandom_range(1) : 0;
    slice.nref1 = slice_type == EZ_SLICE_B ? $urandom_range(1) : 0;
    slice.mbaff = kind == 1;
    slice.field_pic = kind == 2;
    slice.bottom_field = kind == 2 && $urandom_range(1);
    slice.width = $urandom_range(4, 2);
    slice.height = 4;
    slice.first_mb = 1;

    // The last tag of a slice is at least 3, above the next slice's first MB, so every slice
    // changes the tag.
    slice.mb_count = kind == 1 ? 2 * $urandom_range(3, 1) : $urandom_range(5, 2);
    return slice;
  endfunction

  function void take_tags(ez_job job, ez_slice slice);
    snapshot_t list[$];
    int count = ez_model_ctx_snapshots(EZ_PATH_ENC);
    for (int k = -1; k < count; k++) begin
      snapshot_t snapshot;
      snapshot.queue = q;
      snapshot.mb_addr = slice.first_address() + k + 1;
      snapshot.i_slice = slice.slice_type == EZ_SLICE_I;
      ez_model_ctx_bank(EZ_PATH_ENC, k, snapshot.bank);
      list.push_back(snapshot);
    end
    job_snapshots.push_back(list);
    rate_jobs.push_back(job);
  endfunction

  virtual task body();
    int kinds[9] = '{0, 2, 1, 1, 0, 2, 1, 2, 1};
    env.host.setup_queue(q, 0, 0, 0, 1, 4, 4);
    fork
      drive_and_monitor();
    join_none
    querying = 1;
    query_gaps = 1;
    env.wait_cycles(200);
    query_gaps = 0;

    foreach (kinds[i]) begin
      ez_slice slice = tag_slice(kinds[i], i % 3 == 0 ? EZ_SLICE_I : i % 3 == 1 ? EZ_SLICE_P : EZ_SLICE_B);
      ez_job job = env.encode_job(slice, 0);
      job.queue = q;
      if (job.status != EZ_ST_OK)
        ez_log::error($sformatf("%s: the model refuses the slice with status %h", job.name, job.status));
      take_tags(job, slice);
      env.post(q, job);
    end
    env.wait_done(max_cycles);

    query_gaps = 1;
    env.wait_cycles(200);
    querying = 0;
    env.wait_cycles(10);
    stop_monitor = 1;
    env.wait_cycles(2);
    check_responses();
  endtask
endclass

// CABAC_INIT_IDC 3
// A CABAC P or B descriptor with cabac_init_idc 3 completes with DESC_ERR and no DMA transfer or
// m_axis packet, on stream-fed and DRAM-fed encode and decode queues. In I slices and CAVLC slices
// the field is ignored and the job runs. A good job follows each refused one.
class ez_test_init_idc extends ez_test;
  int queues[4] = '{2, 4, 9, 11};  // encode DRAM, encode stream, decode DRAM, decode stream
  ez_burst_log bursts;
  ez_job refused[$];

  function new(ez_env env);
    super.new(env);
  endfunction

  // The slice is made with a legal cabac_init_idc and then given 3 in its descriptor.
  function ez_job idc3_job(bit decode, bit stream, bit cavlc, int slice_type);
    ez_slice slice = small_slice(4);
    ez_job job;
    bit [7:0] expected = (!cavlc && slice_type != EZ_SLICE_I) ? EZ_ST_DESC_ERR : EZ_ST_OK;
    slice.entropy = cavlc;
    slice.slice_type = slice_type;
    slice.init_idc = $urandom_range(2);
    if (slice_type != EZ_SLICE_I) begin
      slice.idr = 0;
      slice.nref0 = $urandom_range(1);
      slice.nref1 = slice_type == EZ_SLICE_B ? $urandom_range(1) : 0;
    end
    job = env.new_job($sformatf("idc3_%s%0d_", cavlc ? "cavlc" : "cabac", slice_type), slice, decode,
                      stream);
    if (expected != EZ_ST_OK) job.write_out = 0;
    env.model_setup(slice);
    void'(ez_model_gen_slice(slice.gen_seed));
    if (decode) begin
      void'(ez_model_write_header());
      void'(ez_model_encode());
      void'(ez_model_set(EZ_P_INIT_IDC, 3));
      env.finish_decode_job(job, slice);
    end else begin
      void'(ez_model_set(EZ_P_INIT_IDC, 3));
      void'(ez_model_write_header());
      job.status = ez_model_encode();
      env.finish_encode_job(job, slice);
    end
    if (job.desc[EZ_D_INIT_IDC+:2] != 2'd3)
      ez_log::error($sformatf("%s: the model's descriptor has cabac_init_idc %0d", job.name,
                              job.desc[EZ_D_INIT_IDC+:2]));
    if (job.status != expected || (expected != EZ_ST_OK && job.mb_count != 0))
      ez_log::error($sformatf("%s: the model gives status %h with %0d MBs, the specification %h",
                              job.name, job.status, job.mb_count, expected));
    if (job.status == EZ_ST_DESC_ERR) begin
      job.check_data = 0;
      refused.push_back(job);
    end
    return job;
  endfunction

  // A refused stream-fed encode job leaves the s_axis packet to the next job, so it gets none.
  task post_job(int q, ez_job job);
    if (!job.decode && job.stream && job.status == EZ_ST_DESC_ERR) begin
      env.host.post(q, job);
      env.posted.push_back(job);
    end else begin
      env.post(q, job);
    end
  endtask

  // No DMA transfer and no m_axis packet for a refused job
  function void check_refused();
    foreach (refused[i]) begin
      ez_job job = refused[i];
      int reads = bursts.touching(0, job.in_addr(), job.decode || !job.stream ? job.desc[EZ_D_IN_LEN+:32] : 0) +
          (job.decode ? 0 : bursts.touching(0, job.desc[EZ_D_HDR_ADDR+:40], job.header.size()));
      int writes = bursts.touching(1, job.out_addr(), job.out_cap());
      if (reads > 0 || writes > 0)
        ez_log::error($sformatf("%s: refused job with %0d read and %0d write bursts on its buffers",
                                job.name, reads, writes));
      for (int b = 0; b < job.out_cap(); b++)
        if (env.mem.read_byte(job.out_addr() + b) != 8'ha5) begin
          ez_log::error($sformatf("%s: byte %0d of the refused job's output buffer was written",
                                  job.name, b));
          break;
        end
      if (job.decode && job.stream &&
          env.sink.packet_first.exists(env.sink.packet_key(job.queue, job.index)))
        ez_log::error($sformatf("%s: refused job sent an m_axis packet", job.name));
    end
    $display("init_idc: %0d refused jobs checked for DMA and m_axis traffic", refused.size());
  endfunction

  virtual task body();
    bursts = new(env);
    fork
      bursts.run();
    join_none
    foreach (queues[k]) env.host.setup_queue(queues[k], k >= 2, k % 2 == 1, 0, 1, 4, 4);
    foreach (queues[k]) begin
      bit decode = k >= 2;
      bit stream = k % 2 == 1;
      post_job(queues[k], idc3_job(decode, stream, 0, EZ_SLICE_P));
      post_job(queues[k], small_job(decode, stream));
      post_job(queues[k], idc3_job(decode, stream, 0, EZ_SLICE_B));
      post_job(queues[k], small_job(decode, stream));
      post_job(queues[k], idc3_job(decode, stream, 0, EZ_SLICE_I));
      post_job(queues[k], idc3_job(decode, stream, 1, EZ_SLICE_P));
      post_job(queues[k], idc3_job(decode, stream, 1, EZ_SLICE_B));
    end
    env.wait_done(max_cycles);
    check_refused();
  endtask
endclass

function automatic ez_test make_host_rules_test(string name, ez_env env);
  ez_test_ring_resize ring_resize;
  ez_test_missing_8x8 missing_8x8;
  ez_test_rate_first_mb rate_first_mb;
  ez_test_init_idc init_idc;
  case (name)
    "ring_resize": begin
      ring_resize = new(env);
      return ring_resize;
    end
    "enc_missing_8x8": begin
      missing_8x8 = new(env);
      return missing_8x8;
    end
    "rate_first_mb": begin
      rate_first_mb = new(env);
      return rate_first_mb;
    end
    "desc_init_idc": begin
      init_idc = new(env);
      return init_idc;
    end
    default: return null;
  endcase
endfunction
