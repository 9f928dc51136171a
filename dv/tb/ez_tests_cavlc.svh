// Cycles at the ports: the first R beat of each line read, the W beat of each line written and
// the trailer beat of each m_axis packet.
class ez_port_probe;
  virtual ez_axi_if axi;
  virtual ez_axis_if m_axis;
  longint cycle;
  longint read_cycle[bit [39:0]];
  longint write_cycle[bit [39:0]];
  longint trailer_cycle[bit [19:0]];  // {tid, index}

  bit [39:0] read_addr[16][$];
  int read_beats[16][$];
  int read_count[16];
  bit [39:0] write_addr[$];
  int write_beats[$];
  int write_count;
  longint write_data[$];

  function new(virtual ez_axi_if axi, virtual ez_axis_if m_axis);
    this.axi = axi;
    this.m_axis = m_axis;
  endfunction

  function void clear();
    for (int id = 0; id < 16; id++) begin
      read_addr[id].delete();
      read_beats[id].delete();
      read_count[id] = 0;
    end
    write_addr.delete();
    write_beats.delete();
    write_data.delete();
    write_count = 0;
  endfunction

  task run();
    clear();
    forever begin
      @(posedge axi.clk);
      cycle++;
      if (!axi.aresetn) begin
        clear();
        continue;
      end
      sample_reads();
      sample_writes();
      if (m_axis.tvalid && m_axis.tready && m_axis.tlast)
        trailer_cycle[{m_axis.tid, m_axis.tdata[EZ_R_T_INDEX+:16]}] = cycle;
    end
  endtask

  function void sample_reads();
    if (axi.arvalid && axi.arready) begin
      read_addr[axi.arid].push_back(axi.araddr);
      read_beats[axi.arid].push_back(axi.arlen + 1);
    end
    if (axi.rvalid && axi.rready && read_addr[axi.rid].size() > 0) begin
      int id = axi.rid;
      bit [39:0] addr = read_addr[id][0] + 16 * read_count[id];
      if (!read_cycle.exists(addr)) read_cycle[addr] = cycle;
      read_count[id]++;
      if (read_count[id] == read_beats[id][0]) begin
        void'(read_addr[id].pop_front());
        void'(read_beats[id].pop_front());
        read_count[id] = 0;
      end
    end
  endfunction

  // Write data may come ahead of its address, so beats wait for their burst.
  function void sample_writes();
    if (axi.awvalid && axi.awready) begin
      write_addr.push_back(axi.awaddr);
      write_beats.push_back(axi.awlen + 1);
    end
    if (axi.wvalid && axi.wready) write_data.push_back(cycle);
    while (write_addr.size() > 0 && write_data.size() > 0) begin
      write_cycle[write_addr[0] + 16 * write_count] = write_data.pop_front();
      write_count++;
      if (write_count == write_beats[0]) begin
        void'(write_addr.pop_front());
        void'(write_beats.pop_front());
        write_count = 0;
      end
    end
  endfunction

  function longint first_read(bit [39:0] addr);
    addr[3:0] = 4'd0;
    return read_cycle.exists(addr) ? read_cycle[addr] : -1;
  endfunction

  function longint last_write(bit [39:0] addr);
    addr[3:0] = 4'd0;
    return write_cycle.exists(addr) ? write_cycle[addr] : -1;
  endfunction

  function longint trailer(int tid, int index);
    bit [19:0] key = {tid[3:0], index[15:0]};
    return trailer_cycle.exists(key) ? trailer_cycle[key] : -1;
  endfunction
endclass

// CAVLC jobs from the model with extra knobs, and the checks every CAVLC encode job gets.
class ez_cavlc_test extends ez_test;
  int skip_pct = -1;
  int intra_pct = -1;
  int density = -1;
  int rewrite = 0;  // 1: every coefficient with three trailing ones, 2: levels at escape boundaries
  ez_job encodes[$];
  int outputs_checked;

  // levels around the level_prefix 14, 15 and 16 boundaries of each suffixLength
  int boundary_levels[$] = '{2, 3, 7, 8, 9, 15, 16, 17, 22, 23, 24, 30, 31, 47, 48, 49, 95, 96, 97,
                             191, 192, 193, 383, 384, 2063, 2064, 2065, 2079, 2080, 4095, 4096,
                             4111, 4112, 6159, 6160, 8207, 8208, 16383, 16400, 32767};

  function new(ez_env env);
    super.new(env);
  endfunction

  function ez_slice cavlc_slice(int slice_type, int mb_max = 12);
    ez_slice slice = small_slice(mb_max);
    slice.entropy = 1;
    slice.slice_type = slice_type;
    if (slice_type != EZ_SLICE_I) begin
      slice.idr = 0;
      slice.nal_ref_idc = $urandom_range(3);
      slice.nref0 = $urandom_range(2);
      slice.nref1 = slice_type == EZ_SLICE_B ? $urandom_range(2) : 0;
      slice.direct8x8 = $urandom_range(3) > 0;
    end
    return slice;
  endfunction

  // RECORDS
  function void make_records(ez_slice slice);
    env.model_setup(slice);
    if (skip_pct >= 0) void'(ez_model_set(EZ_G_SKIP_PCT, skip_pct));
    if (intra_pct >= 0) void'(ez_model_set(EZ_G_INTRA_PCT, intra_pct));
    if (density >= 0) void'(ez_model_set(EZ_G_DENSITY, density));
    void'(ez_model_gen_slice(slice.gen_seed));
    if (rewrite != 0) rewrite_blocks(rewrite);
    void'(ez_model_write_header());
  endfunction

  function int category_size(int category);
    case (category)
      EZ_CAT_LUMA_AC, EZ_CAT_CHROMA_AC: return 15;
      EZ_CAT_CHROMA_DC: return 4;
      EZ_CAT_LUMA_DC, EZ_CAT_LUMA_4X4: return 16;
      default: return 64;
    endcase
  endfunction

  function int boundary_level();
    int level = boundary_levels[$urandom_range(boundary_levels.size() - 1)];
    if ($urandom_range(15) == 0) return -32768;
    return $urandom_range(1) ? level : -level;
  endfunction

  // The trailing ones of a 4x4 block are its last three coefficients in scan order. An 8x8 block
  // is coded as four interleaved 4x4 blocks, so its last twelve coefficients are the ones.
  function bit trailing_position(int size, int position);
    return size == 64 ? position >= 52 : position >= size - 3;
  endfunction

  // Rewrite the blocks of an I slice without I_PCM in the model's record buffer.
  function void rewrite_blocks(int mode);
    bit [127:0] beats[$];
    bit [127:0] records[$];
    int i = 0;
    env.read_beats(EZ_BUF_REC, beats);
    while (i < beats.size()) begin
      bit [127:0] header = beats[i++];
      int blocks = header[EZ_R_BLOCKS+:6];
      if (header[EZ_R_TAG+:4] != EZ_TAG_MB) begin
        ez_log::error($sformatf("rewrite: beat %0d is not an MB header: %h", i - 1, header));
        return;
      end
      records.push_back(header);
      if (header[EZ_R_MB_TYPE+:6] == 0) records.push_back(beats[i++]);
      for (int b = 0; b < blocks; b++) begin
        bit [127:0] block = beats[i++];
        bit [127:0] lanes = '0;
        int size = category_size(block[EZ_R_CAT+:4]);
        int count = 0;
        i += ($countones(block[63:0]) + 7) / 8;
        if (mode == 1) block[63:0] = size == 64 ? '1 : (64'd1 << size) - 1;
        records.push_back(block);
        for (int position = 0; position < size; position++) begin
          int level;
          if (!block[position]) continue;
          if (mode == 1 && trailing_position(size, position)) level = $urandom_range(1) ? 1 : -1;
          else level = boundary_level();
          lanes[16*(count%8)+:16] = level;
          count++;
          if (count % 8 == 0) begin
            records.push_back(lanes);
            lanes = '0;
          end
        end
        if (count % 8 != 0) records.push_back(lanes);
      end
    end
    ez_model_buf_clear(EZ_BUF_REC);
    foreach (records[k]) ez_model_buf_push_beat(EZ_BUF_REC, records[k]);
    if (ez_model_check_records() != EZ_ST_OK)
      ez_log::error($sformatf("rewrite: the model rejects the records at MB %0d, status %h",
                              ez_model_get(EZ_RES_ERR_MB), ez_model_get(EZ_RES_STATUS)));
  endfunction

  // JOBS
  function ez_job cavlc_encode(ez_slice slice, bit stream);
    ez_job job = env.new_job("cavlc_enc", slice, 0, stream);
    make_records(slice);
    job.status = ez_model_encode();
    env.finish_encode_job(job, slice);
    check_parameters(job);
    encodes.push_back(job);
    return job;
  endfunction

  // Decode job of the NAL unit the model coded last, before any other model call.
  function ez_job decode_last(ez_slice slice, bit stream);
    ez_job job = env.new_job("cavlc_dec", slice, 1, stream);
    env.finish_decode_job(job, slice);
    return job;
  endfunction

  function ez_job cavlc_decode(ez_slice slice, bit stream, int corrupt_bytes = 0,
                               int truncate_to = -1);
    ez_job job = env.new_job("cavlc_dec", slice, 1, stream);
    make_records(slice);
    void'(ez_model_encode());
    env.damage_nal(corrupt_bytes, truncate_to);
    env.finish_decode_job(job, slice);
    return job;
  endfunction

  // ENCODE CHECKS
  // The slice's parameter file must name CAVLC, and the PPS written with it must carry
  // entropy_coding_mode_flag 0, or the ffmpeg check would read the slice as CABAC.
  function void check_parameters(ez_job job);
    int file;
    string line;
    bit seen = 0;
    if (!job.write_out) return;
    file = $fopen({job.base, ".params"}, "r");
    if (file == 0) begin
      ez_log::error($sformatf("%s: cannot read %s.params", job.name, job.base));
      return;
    end
    while ($fgets(line, file) > 0) if (line == "entropy 1\n" || line == "entropy 1") seen = 1;
    $fclose(file);
    if (!seen) ez_log::error($sformatf("%s: %s.params does not name CAVLC", job.name, job.base));
    if (pps_entropy_flag(job.parameter_sets) != 0)
      ez_log::error($sformatf("%s: the PPS does not carry entropy_coding_mode_flag 0", job.name));
  endfunction

  // entropy_coding_mode_flag of the first PPS in a byte stream, or -1
  function int pps_entropy_flag(input byte unsigned stream[$]);
    byte unsigned rbsp[$];
    int position = 0;
    for (int i = 0; i + 3 < stream.size(); i++) begin
      if (!(stream[i] == 0 && stream[i+1] == 0 && stream[i+2] == 1 && stream[i+3][4:0] == 8)) continue;
      env.nal_to_rbsp(stream[i:stream.size()-1], rbsp);
      for (int field = 0; field < 2; field++) begin
        int zeros = 0;
        while (position < 8 * rbsp.size() && !rbsp[position/8][7-position%8]) begin
          zeros++;
          position++;
        end
        position += zeros + 1;
      end
      if (position >= 8 * rbsp.size()) return -1;
      return rbsp[position/8][7-position%8];
    end
    return -1;
  endfunction

  // Bits of the NAL unit in memory from the first bit after the slice header to the stop bit.
  function int slice_data_bits(ez_job job, int count);
    byte unsigned nal[$];
    byte unsigned rbsp[$];
    int last;
    env.mem.read_bytes(job.out_addr(), count, nal);
    env.nal_to_rbsp(nal, rbsp);
    last = rbsp.size() - 1;
    while (last >= 0 && rbsp[last] == 0) last--;
    if (last < 0) return -1;
    for (int position = 0; position < 8; position++)
      if (rbsp[last][position]) return 8 * last + 8 - position - job.desc[EZ_D_HDR_BITS+:13];
    return -1;
  endfunction

  // est_bits must be 256 times the slice data bits written, stop bit included.
  function void check_outputs();
    foreach (encodes[k]) begin
      ez_job job = encodes[k];
      int bits;
      if (!job.done || job.completion[EZ_C_STATUS+:8] != EZ_ST_OK) continue;
      bits = slice_data_bits(job, job.completion[EZ_C_OUT_BYTES+:32]);
      outputs_checked++;
      if (bits <= 0) ez_log::error($sformatf("%s: no stop bit in the NAL unit written", job.name));
      else if (env.sb.est_bits(job.completion) != 256 * longint'(bits))
        ez_log::error($sformatf("%s: est_bits %0d, the NAL unit written has %0d slice data bits",
                                job.name, env.sb.est_bits(job.completion), bits));
    end
    $display("%0d CAVLC encode outputs checked", outputs_checked);
  endfunction

  // FIXTURES
  function string manifest();
    string path = "build/tb/fixtures/manifest.txt";
    void'($value$plusargs("FIXTURES=%s", path));
    path = {path.substr(0, path.len() - 5), "_cavlc.txt"};
    void'($value$plusargs("CAVLC_FIXTURES=%s", path));
    return path;
  endfunction
endclass

// Random I, P and B slices in 4:2:0 and 4:0:0, from memory and from s_axis.
class ez_test_cavlc_enc extends ez_cavlc_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(6, 0, 1, 0, 1, 4, 4);
    for (int i = 0; i < 15; i++) begin
      ez_slice slice = cavlc_slice(2 - i % 3);
      bit stream = (i / 3) % 2;
      if (i % 4 == 1) slice.chroma = 0;
      if (i % 5 == 2) slice.pcm_pct = 20;
      if (i % 7 == 3) slice.heavy = 1;
      env.post(stream ? 6 : 0, cavlc_encode(slice, stream));
    end
    env.wait_done(max_cycles);
    check_outputs();
  endtask
endclass

// Random I, P and B slices decoded to memory and to m_axis.
class ez_test_cavlc_dec extends ez_cavlc_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.host.setup_queue(2, 1, 0, 0, 1, 4, 4);
    env.host.setup_queue(11, 1, 1, 0, 1, 4, 4);
    for (int i = 0; i < 15; i++) begin
      ez_slice slice = cavlc_slice(i % 3);
      bit stream = (i / 3) % 2;
      if (i % 4 == 2) slice.chroma = 0;
      if (i % 5 == 1) slice.pcm_pct = 20;
      if (i % 7 == 4) slice.heavy = 1;
      env.post(stream ? 11 : 2, cavlc_decode(slice, stream));
    end
    env.wait_done(max_cycles);
  endtask
endclass

// libx264 CAVLC slices decoded by the RTL, then the RTL's records encoded again by the RTL.
class ez_test_cavlc_fixtures extends ez_cavlc_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  // Bytes must match the fixture's from the start code to the stop bit of the RTL's slice. The
  // descriptor's zero_byte need not be the fixture's, so leading zero bytes are skipped.
  function void compare_fixture(ez_job job);
    byte unsigned seen[$];
    int count = job.completion[EZ_C_OUT_BYTES+:32];
    int first = 0;
    int shift = 0;
    bit [7:0] mask = 8'hff;
    env.mem.read_bytes(job.out_addr(), count, seen);
    while (first < count && seen[first] == 0) first++;
    while (shift < job.nal.size() && job.nal[shift] == 0) shift++;
    shift -= first;
    if (count == 0 || first < 2 || count + shift > job.nal.size()) begin
      ez_log::error($sformatf("%s: %0d bytes for a fixture of %0d", job.name, count, job.nal.size()));
      return;
    end
    for (int i = first; i < count - 1; i++)
      if (seen[i] != job.nal[i+shift]) begin
        ez_log::error($sformatf("%s: byte %0d is %02h, the fixture has %02h", job.name, i, seen[i],
                                job.nal[i+shift]));
        return;
      end
    for (int b = 0; b < 8 && !seen[count-1][b]; b++) mask[b] = 1'b0;
    if (((seen[count-1] ^ job.nal[count-1+shift]) & mask) != 0)
      ez_log::error($sformatf("%s: last byte %02h, the fixture has %02h", job.name, seen[count-1],
                              job.nal[count-1+shift]));
  endfunction

  virtual task body();
    string prefixes[$];
    int checked = 0;
    env.read_manifest(manifest(), prefixes);
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(1, 1, 0, 0, 1, 4, 4);
    env.host.setup_queue(12, 1, 1, 0, 1, 4, 4);
    foreach (prefixes[i]) begin
      ez_job decode = env.fixture_decode_job(prefixes[i], 0);
      ez_job encode;
      bit [127:0] records[$];
      int beats;
      if (decode == null) continue;
      env.post(1, decode);
      if (i % 3 == 2) begin
        ez_job copy = env.fixture_decode_job(prefixes[i], 1);
        if (copy != null) env.post(12, copy);
      end
      env.wait_done(max_cycles);
      if (!decode.done || decode.completion[EZ_C_STATUS+:8] != EZ_ST_OK) continue;
      beats = decode.completion[EZ_C_OUT_BYTES+:32] / 16 - 1;
      for (int k = 0; k < beats; k++) records.push_back(env.mem.read_line(decode.out_addr() + 16 * k));
      encode = env.fixture_encode_job(prefixes[i], records);
      if (encode == null) continue;
      encodes.push_back(encode);
      env.post(0, encode);
      env.wait_done(max_cycles);
      if (encode.done && encode.completion[EZ_C_STATUS+:8] == EZ_ST_OK) begin
        compare_fixture(encode);
        checked++;
      end
    end
    check_outputs();
    $display("%0d CAVLC fixture slices encoded again", checked);
    if (prefixes.size() == 0) ez_log::error("no CAVLC fixture slices");
    else if (checked == 0) ez_log::error("no CAVLC fixture slice was encoded again");
  endtask
endclass

// What the RTL encodes the RTL decodes, and the records come back unchanged.
class ez_test_cavlc_loopback extends ez_cavlc_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(1, 1, 1, 0, 1, 4, 4);
    env.host.setup_queue(2, 1, 0, 0, 1, 4, 4);
    for (int i = 0; i < 9; i++) begin
      ez_slice slice = cavlc_slice(i % 3);
      ez_job source;
      ez_job loop_job;
      byte unsigned nal[$];
      if (i % 4 == 3) slice.chroma = 0;
      source = cavlc_encode(slice, 0);
      env.post(0, source);
      env.wait_done(max_cycles);
      if (!source.done || source.completion[EZ_C_STATUS+:8] != EZ_ST_OK) continue;
      env.mem.read_bytes(source.out_addr(), source.completion[EZ_C_OUT_BYTES+:32], nal);
      loop_job = env.decode_nal(slice, nal, i % 2);
      if (loop_job.status != EZ_ST_OK || loop_job.expect_records.size() != source.records.size() + 1)
        ez_log::error($sformatf("loopback %0d: the model decodes the RTL slice with status %h into %0d beats, %0d sent",
                                i, loop_job.status, loop_job.expect_records.size() - 1,
                                source.records.size()));
      else
        foreach (source.records[k])
          if (loop_job.expect_records[k] != source.records[k]) begin
            ez_log::error($sformatf("loopback %0d: the model decode of the RTL slice differs at beat %0d",
                                    i, k));
            break;
          end
      env.post(i % 2 ? 1 : 2, loop_job);
    end
    env.wait_done(max_cycles);
    check_outputs();
  endtask
endclass

// CABAC and CAVLC jobs of different queues interleaved on both engines.
class ez_test_cavlc_mixed extends ez_cavlc_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  virtual task body();
    int queues[$] = '{0, 1, 5, 2, 3, 4};
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(1, 0, 1, 0, 1, 4, 4);
    env.host.setup_queue(5, 0, 0, 1, 2, 4, 4);
    env.host.setup_queue(2, 1, 0, 0, 1, 4, 4);
    env.host.setup_queue(3, 1, 1, 0, 1, 4, 4);
    env.host.setup_queue(4, 1, 0, 1, 2, 4, 4);
    for (int i = 0; i < 4; i++) begin
      ez_slice cabac = small_slice(8);
      cabac.slice_type = i % 3 == 2 ? EZ_SLICE_I : i % 2;
      if (cabac.slice_type != EZ_SLICE_I) begin
        cabac.idr = 0;
        cabac.init_idc = $urandom_range(2);
        cabac.nref0 = $urandom_range(1);
      end
      env.post(0, env.encode_job(cabac, 0), 0);
      env.post(1, cavlc_encode(cavlc_slice(i % 3, 8), 1), 0);
      env.post(5, cavlc_encode(cavlc_slice((i + 1) % 3, 8), 0), 0);
      env.post(2, env.decode_job(small_slice(8), 0), 0);
      env.post(3, cavlc_decode(cavlc_slice((i + 2) % 3, 8), 1), 0);
      env.post(4, cavlc_decode(cavlc_slice(i % 3, 8), 0), 0);
    end
    foreach (queues[k]) env.host.write_tail(queues[k]);
    env.wait_done(max_cycles * 2);
    check_outputs();
  endtask
endclass

// nC at slice and picture edges, the longest coeff_token codes, deep level escapes, skip runs
// across rows and I_PCM neighbors, each slice encoded and decoded.
class ez_test_cavlc_corners extends ez_cavlc_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  function ez_slice corner(int i);
    ez_slice slice = cavlc_slice(EZ_SLICE_I, 12);
    skip_pct = -1;
    intra_pct = -1;
    density = -1;
    rewrite = 0;
    case (i)
      0: begin
        slice.width = 1;
        slice.height = 8;
        slice.first_mb = 1;
        slice.mb_count = 7;
        slice.pcm_pct = 40;
      end
      1: begin
        slice.width = 5;
        slice.height = 3;
        slice.first_mb = 3;
        slice.mb_count = 11;
        slice.chroma = 0;
        slice.heavy = 1;
      end
      2: begin
        slice.width = 4;
        slice.height = 3;
        slice.first_mb = 0;
        slice.mb_count = 12;
        slice.pcm_pct = 0;
        slice.t8x8_pct = 50;
        rewrite = 1;
      end
      3: begin
        slice.width = 3;
        slice.height = 3;
        slice.first_mb = 2;
        slice.mb_count = 7;
        slice.pcm_pct = 0;
        slice.chroma = 0;
        rewrite = 1;
      end
      4: begin
        slice.width = 4;
        slice.height = 2;
        slice.first_mb = 0;
        slice.mb_count = 8;
        slice.pcm_pct = 0;
        rewrite = 2;
      end
      5: begin
        slice.level_limit_pct = 60;
        slice.heavy = 1;
        slice.pcm_pct = 0;
      end
      6: begin
        slice = cavlc_slice(EZ_SLICE_P, 12);
        slice.width = 3;
        slice.height = 4;
        slice.first_mb = 0;
        slice.mb_count = 12;
        skip_pct = 80;
      end
      7: begin
        slice = cavlc_slice(EZ_SLICE_B, 12);
        slice.width = 2;
        slice.height = 5;
        slice.first_mb = 1;
        slice.mb_count = 9;
        skip_pct = 70;
      end
      8: begin
        slice = cavlc_slice(EZ_SLICE_P, 12);
        slice.width = 4;
        slice.height = 3;
        slice.first_mb = 0;
        slice.mb_count = 12;
        slice.pcm_pct = 60;
        intra_pct = 50;
        density = 80;
      end
      9: begin
        slice = cavlc_slice(EZ_SLICE_B, 12);
        slice.width = 3;
        slice.height = 3;
        slice.first_mb = 0;
        slice.mb_count = 9;
        slice.heavy = 1;
        slice.level_limit_pct = 40;
        intra_pct = 30;
        slice.pcm_pct = 30;
      end
      10: begin
        slice.width = 512;
        slice.height = 2;
        slice.first_mb = 0;
        slice.mb_count = 516;
        slice.chroma = 0;
        slice.pcm_pct = 10;
      end
      default: begin
        slice = cavlc_slice(EZ_SLICE_P, 12);
        slice.width = 512;
        slice.height = 2;
        slice.first_mb = 508;
        slice.mb_count = 8;
        skip_pct = 50;
      end
    endcase
    return slice;
  endfunction

  virtual task body();
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(2, 1, 0, 0, 1, 4, 4);
    env.host.setup_queue(11, 1, 1, 0, 1, 4, 4);
    for (int i = 0; i < 12; i++) begin
      ez_slice slice = corner(i);
      ez_job encode = cavlc_encode(slice, 0);
      ez_job decode = decode_last(slice, i % 2);
      if (encode.status != EZ_ST_OK)
        ez_log::error($sformatf("corner %0d: the model does not encode the slice (status %h)", i,
                                encode.status));
      env.post(0, encode);
      env.post(i % 2 ? 11 : 2, decode);
    end
    env.wait_done(max_cycles * 4);
    check_outputs();
  endtask
endclass

// Corrupted and truncated slices on the decode path while both encode queues keep the encode
// path busy, each followed by a good slice of the same queue.
class ez_test_cavlc_errors extends ez_cavlc_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  function ez_job bad_decode(int i, bit stream);
    ez_slice slice = cavlc_slice(i % 3, 12);
    ez_job job;
    case (i % 6)
      0: return cavlc_decode(slice, stream, 0, $urandom_range(12, 6));
      1: return cavlc_decode(slice, stream, 1 + $urandom_range(3));
      2: return cavlc_decode(slice, stream, 0, 20 + $urandom_range(40));
      3: return env.damaged_start(slice, stream, i % 3);
      4: begin
        // the descriptor names a picture that ends before the slice does
        job = env.new_job("cavlc_dec", slice, 1, stream);
        make_records(slice);
        void'(ez_model_encode());
        if (ez_model_get(EZ_RES_MB_COUNT) < 2) return cavlc_decode(slice, stream, 8);
        void'(ez_model_set(EZ_P_PIC_SIZE, slice.first_mb + ez_model_get(EZ_RES_MB_COUNT) - 1));
        env.finish_decode_job(job, slice);
        return job;
      end
      default: return cavlc_decode(slice, stream, 8);
    endcase
  endfunction

  virtual task body();
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(6, 0, 1, 0, 1, 4, 4);
    env.host.setup_queue(13, 1, 0, 0, 1, 4, 4);
    env.host.setup_queue(14, 1, 1, 0, 1, 4, 4);
    for (int i = 0; i < 12; i++) begin
      ez_slice slice = cavlc_slice(2 - i % 3, 12);
      slice.mb_count = slice.mb_limit;
      if (slice.first_mb + slice.mb_count > slice.pic_size()) slice.first_mb = 0;
      if (slice.mb_count > slice.pic_size()) slice.mb_count = slice.pic_size();
      env.post(i % 2 ? 6 : 0, cavlc_encode(slice, i % 2), 0);
    end
    env.host.write_tail(0);
    env.host.write_tail(6);
    for (int i = 0; i < 12; i++) begin
      int q = i % 2 ? 14 : 13;
      env.post(q, bad_decode(i, q == 14));
      env.post(q, cavlc_decode(cavlc_slice((i + 1) % 3, 12), q == 14));
    end
    env.wait_done(max_cycles * 2);
    check_outputs();
  endtask
endclass

// Coefficients per cycle on the coefficient-heavy fixtures, counted at the ports.
class ez_test_cavlc_perf extends ez_cavlc_test;
  function new(ez_env env);
    super.new(env);
  endfunction

  function bit has_text(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  function void report(string path, real rates[$]);
    real low = 1.0e9;
    real sum = 0.0;
    foreach (rates[i]) begin
      $display("METRIC cavlc_%s_coeffs_per_cycle_slice%0d %0.3f", path, i, rates[i]);
      sum += rates[i];
      if (rates[i] < low) low = rates[i];
    end
    if (rates.size() == 0) begin
      ez_log::error($sformatf("no CAVLC %s slice measured", path));
      return;
    end
    $display("METRIC cavlc_%s_coeffs_per_cycle_min %0.3f", path, low);
    $display("METRIC cavlc_%s_coeffs_per_cycle_mean %0.3f", path, sum / rates.size());
  endfunction

  virtual task body();
    ez_port_probe probe = new(env.mem.vif, env.sink.vif);
    string prefixes[$];
    real decode_rates[$];
    real encode_rates[$];
    env.read_manifest(manifest(), prefixes);
    fork
      probe.run();
    join_none
    env.mem.read_latency_min = 10;
    env.mem.read_latency_max = 20;
    env.mem.write_latency_min = 10;
    env.mem.write_latency_max = 10;
    env.host.setup_queue(0, 0, 0, 0, 1, 4, 4);
    env.host.setup_queue(9, 1, 1, 0, 1, 4, 4);
    foreach (prefixes[i]) begin
      ez_job decode;
      ez_job encode;
      bit [127:0] records[$];
      int coefficients;
      longint first;
      longint last;
      if (!has_text(prefixes[i], "heavy")) continue;
      decode = env.fixture_decode_job(prefixes[i], 1);
      if (decode == null) continue;
      coefficients = ez_model_rec_coeffs(EZ_BUF_DEC);
      env.post(9, decode);
      env.wait_done(max_cycles * 2);
      first = probe.first_read(decode.in_addr());
      last = probe.trailer(9, decode.index);
      if (decode.done && decode.completion[EZ_C_STATUS+:8] == EZ_ST_OK && first >= 0 && last > first)
        decode_rates.push_back(real'(coefficients) / real'(last - first + 1));

      for (int k = 0; k + 1 < decode.expect_records.size(); k++) records.push_back(decode.expect_records[k]);
      encode = env.fixture_encode_job(prefixes[i], records);
      if (encode == null) continue;
      coefficients = ez_model_rec_coeffs(EZ_BUF_REC);
      encodes.push_back(encode);
      env.post(0, encode);
      env.wait_done(max_cycles * 2);
      first = probe.first_read(encode.in_addr());
      last = probe.last_write(encode.out_addr() + encode.completion[EZ_C_OUT_BYTES+:32] - 1);
      if (encode.done && encode.completion[EZ_C_STATUS+:8] == EZ_ST_OK && first >= 0 && last > first)
        encode_rates.push_back(real'(coefficients) / real'(last - first + 1));
    end
    report("enc", encode_rates);
    report("dec", decode_rates);
    check_outputs();
  endtask
endclass

function automatic ez_test make_cavlc_test(string name, ez_env env);
  ez_test_cavlc_enc enc;
  ez_test_cavlc_dec dec;
  ez_test_cavlc_fixtures fixtures;
  ez_test_cavlc_loopback loopback;
  ez_test_cavlc_mixed mixed;
  ez_test_cavlc_corners corners;
  ez_test_cavlc_errors errors;
  ez_test_cavlc_perf perf;
  case (name)
    "cavlc_enc": begin
      enc = new(env);
      return enc;
    end
    "cavlc_dec": begin
      dec = new(env);
      return dec;
    end
    "cavlc_fixtures": begin
      fixtures = new(env);
      return fixtures;
    end
    "cavlc_loopback": begin
      loopback = new(env);
      return loopback;
    end
    "cavlc_mixed": begin
      mixed = new(env);
      return mixed;
    end
    "cavlc_corners": begin
      corners = new(env);
      return corners;
    end
    "cavlc_errors": begin
      errors = new(env);
      return errors;
    end
    "cavlc_perf": begin
      perf = new(env);
      return perf;
    end
    default: return null;
  endcase
endfunction
