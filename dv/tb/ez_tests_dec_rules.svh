// Decode cases of the held top record, of a skipped pair at out_cap and of CAVLC codes refused just
// ahead of the stop bit, each checked against the specification's outcome.
class ez_test_dec_rules extends ez_test_il_rules;
  int legal_posted;

  function new(ez_env env, string name);
    super.new(env, name);
  endfunction

  // RBSP BITS
  function void nal_bits(byte unsigned nal[$], ref bit bits[$]);
    byte unsigned rbsp[$];
    env.nal_to_rbsp(nal, rbsp);
    bits.delete();
    foreach (rbsp[i]) for (int b = 7; b >= 0; b--) bits.push_back(rbsp[i][b]);
  endfunction

  function int stop_bit(bit bits[$]);
    int last = bits.size() - 1;
    while (last > 0 && !bits[last]) last--;
    return last;
  endfunction

  function bit bits_match(bit bits[$], int at, string code);
    if (at < 0 || at + code.len() > bits.size()) return 0;
    for (int i = 0; i < code.len(); i++) if (bits[at+i] != (code[i] == "1")) return 0;
    return 1;
  endfunction

  function void push_code(ref bit bits[$], input string code);
    for (int i = 0; i < code.len(); i++) bits.push_back(code[i] == "1");
  endfunction

  function string ue_code(int value);
    bit code[$];
    string text = "";
    ue_bits(value, code);
    foreach (code[i]) text = {text, code[i] ? "1" : "0"};
    return text;
  endfunction

  // The code padded with random bits to the length
  function string padded(string code, int length);
    string text = code;
    while (text.len() < length) text = {text, $urandom_range(1) ? "1" : "0"};
    return text;
  endfunction

  // The NAL unit's start code and header byte, then the bits as its RBSP up to a byte boundary
  function void rebuild(ref byte unsigned nal[$], input bit bits[$]);
    byte unsigned rbsp[$];
    int prefix = 0;
    while (bits.size() % 8) bits.push_back(1'b0);
    while (prefix + 2 < nal.size() && !(nal[prefix] == 0 && nal[prefix+1] == 0 && nal[prefix+2] == 1))
      prefix++;
    nal = nal[0:prefix+3];
    for (int i = 0; i < bits.size(); i += 8) begin
      byte unsigned value = 0;
      for (int b = 0; b < 8; b++) value = {value[6:0], bits[i+b]};
      rbsp.push_back(value);
    end
    append_rbsp(nal, rbsp);
  endfunction

  // Bits from the first to the stop bit swapped for the code and a new stop bit
  function void replace_tail(ref byte unsigned nal[$], input int first, string code);
    bit bits[$];
    nal_bits(nal, bits);
    bits = bits[0:first-1];
    push_code(bits, code);
    bits.push_back(1'b1);
    rebuild(nal, bits);
  endfunction

  // RECORD BEATS
  function bit [127:0] mb_header(int address, int mb_type, int cbp, int qp_delta, int blocks,
                                 bit field = 0);
    bit [127:0] header = '0;
    header[EZ_R_TAG+:4] = EZ_TAG_MB;
    header[EZ_R_MB_ADDR+:18] = address;
    header[EZ_R_MB_TYPE+:6] = mb_type;
    header[EZ_R_CBP+:6] = cbp;
    header[EZ_R_QP_DELTA+:7] = qp_delta;
    header[EZ_R_BLOCKS+:6] = blocks;
    header[EZ_R_FIELD] = field;
    return header;
  endfunction

  function bit [127:0] predicted_modes();
    bit [127:0] intra = '0;
    intra[EZ_R_TAG+:4] = EZ_TAG_INTRA;
    for (int i = 0; i < 16; i++) intra[EZ_R_IPRED_W*i+3] = 1'b1;
    return intra;
  endfunction

  // A block beat and its level beats, levels in ascending scan order
  function void push_block(ref bit [127:0] records[$], input int category, int index,
                           bit [63:0] significance, int levels[$], bit wide);
    bit [127:0] block = '0;
    int per = wide ? EZ_R_WIDE_LEVELS_PER_BEAT : EZ_R_LEVELS_PER_BEAT;
    int lane = wide ? 32 : 16;
    block[EZ_R_SIGMAP+:64] = significance;
    block[EZ_R_TAG+:4] = EZ_TAG_BLOCK;
    block[EZ_R_CAT+:4] = category;
    block[EZ_R_BLK_IDX+:4] = index;
    records.push_back(block);
    for (int j = 0; j < levels.size(); j += per) begin
      bit [127:0] beat = '0;
      for (int k = 0; k < per && j + k < levels.size(); k++) begin
        bit [31:0] value = levels[j+k];
        beat[lane*k+:32] = wide ? value : {16'd0, value[15:0]};
      end
      records.push_back(beat);
    end
  endfunction

  function int random_one();
    return $urandom_range(1) ? 1 : -1;
  endfunction

  // HELD TOP RECORD
  // Pair 0 of an MBAFF slice, two MBs wide: a skipped top MB and an I_NxN bottom MB with one luma
  // level, then in a two-pair slice a skipped pair.
  function void held_records(ez_slice slice, int qp_delta, bit field, bit wide,
                             ref bit [127:0] records[$]);
    int i_nxn = slice.slice_type == EZ_SLICE_B ? 23 : 5;
    records.delete();
    records.push_back(skip_header(0, field));
    records.push_back(mb_header(1, i_nxn, 1, qp_delta, 1, field));
    records.push_back(predicted_modes());
    push_block(records, EZ_CAT_LUMA_4X4, 0, 64'h1, '{random_one()}, wide);
    if (slice.mb_count == 4) begin
      records.push_back(skip_header(2, field));
      records.push_back(skip_header(3, field));
    end
  endfunction

  // Kind 0 codes mb_qp_delta 30 at 14 bits luma, whose range reaches 43, and decodes it at 8 bits.
  // Kind 1 (CAVLC) codes the bottom MB's mb_type again as a value above the slice type's range.
  function ez_job held_case(bit entropy, int slice_type, int kind, longint out_cap, bit stream);
    ez_slice slice = il_slice(1, slice_type, entropy, 2, 2, 0, $urandom_range(2, 1));
    bit [127:0] records[$];
    byte unsigned nal[$];
    bit field = $urandom_range(1);
    string label = $sformatf("held%0d_%s_cap%0d", kind, slice_type == EZ_SLICE_B ? "b" : "p",
                             out_cap);
    ez_job job;
    if (kind == 0) slice.depth_luma = 6;
    held_records(slice, kind == 0 ? 30 : $urandom_range(4) - 2, field, kind == 0, records);
    if (!model_nal(slice, records, nal)) begin
      ez_log::error($sformatf("%s: the model refuses the %s slice", name, label));
      return null;
    end
    slice.depth_luma = 0;

    // mb_skip_run 1, the pair's flag, then mb_type
    if (kind == 1) begin
      bit bits[$];
      bit code[$];
      int first = ez_model_get(EZ_P_HDR_BITS);
      string skip_run = ue_code(1);
      string old_type = ue_code(slice_type == EZ_SLICE_B ? 23 : 5);
      int bad = slice_type == EZ_SLICE_B ? $urandom_range(80, 49) : $urandom_range(80, 31);
      nal_bits(nal, bits);
      if (!bits_match(bits, first, {skip_run, field ? "1" : "0", old_type})) begin
        ez_log::error($sformatf("%s: the model's %s slice does not start as expected", name, label));
        return null;
      end
      first += skip_run.len() + 1;
      ue_bits(bad, code);
      bits = {bits[0:first-1], code, bits[first+old_type.len():$]};
      rebuild(nal, bits);
      label = $sformatf("%s_type%0d", label, bad);
    end

    if (!stream) slice.out_cap = out_cap;
    job = decode_changed(slice, nal, -1, 0, label, stream);
    expect_outcome(job, EZ_ST_DEC_SYNTAX, 0, 0);
    expect_source(job, records, 0, 0);
    return job;
  endfunction

  function void held_cases(ref ez_job cases[$]);
    longint caps[$] = '{16, 17, 24, 31, 32, 47, 48, 51, 63, 66, 80, 96, 112, 4096};
    for (int entropy = 0; entropy < 2; entropy++)
    for (int kind = 0; kind < 1 + entropy; kind++)
    for (int slice_type = 0; slice_type < 2; slice_type++) begin
      foreach (caps[i]) cases.push_back(held_case(entropy, slice_type, kind, caps[i], 0));
      cases.push_back(held_case(entropy, slice_type, kind, -1, 1));
    end
  endfunction

  // SKIPPED PAIR AT OUT_CAP
  // An MBAFF slice of four pairs, two MBs wide, whose first pair is skipped with the inferred
  // flag 0 and whose other MBs are coded. out_cap holds the top record and the trailer only.
  function ez_job pair_cap_case(bit entropy, int slice_type, int out_cap);
    ez_slice slice = il_slice(1, slice_type, entropy, 2, 4, 0, 4);
    bit [127:0] records[$];
    byte unsigned nal[$];
    ez_job job;
    slice.skip_pct = 0;
    model_records(slice, records);
    drop_mbs(records, 0, 2);
    records.push_front(skip_header(1, 1'b0));
    records.push_front(skip_header(0, 1'b0));
    if (!model_nal(slice, records, nal)) begin
      ez_log::error($sformatf("%s: the model refuses a slice that starts with a skipped pair",
                              name));
      return null;
    end
    slice.out_cap = out_cap;
    job = decode_changed(slice, nal, -1, 0,
                         $sformatf("pair_cap_%s_%s_%0d", entropy ? "cavlc" : "cabac",
                                   slice_type == EZ_SLICE_B ? "b" : "p", out_cap), 0);
    expect_outcome(job, EZ_ST_DEC_OUT_OVERFLOW, 0, 0);
    expect_source(job, records, 0, 0);
    return job;
  endfunction

  function void pair_cap_cases(ref ez_job cases[$]);
    for (int entropy = 1; entropy >= 0; entropy--)
    for (int slice_type = 0; slice_type < 2; slice_type++)
    for (int out_cap = 32; out_cap < 48; out_cap++)
    cases.push_back(pair_cap_case(entropy, slice_type, out_cap));
  endfunction

  // REFUSED CODES AHEAD OF THE STOP BIT
  // CAVLC I slices of one MB, or two MBs in the picture's first row. The first of two is I_NxN
  // with luma 4x4 block 5 holding left_count levels, so the DC block of the second has nC equal
  // to left_count. The last MB is I_16x16 and ends in the element refused:
  //   0 an empty DC block, ending in its coeff_token,
  //   1 a DC block of one coefficient, ending in total_zeros,
  //   2 a DC block with coefficients at scan positions 15 and position, ending in run_before with
  //     14 zeros left,
  //   3 an empty luma DC block and chroma DC blocks, the Cr one with four levels of magnitude 1,
  //     ending in the fourth level's level_prefix 0.
  // The element's code is found before the stop bit and swapped for the refused code, padded to
  // distance bits with the new stop bit after them.
  function ez_job refused_case(int element, int left_count, int position, int distance,
                               string refused);
    ez_slice slice = new();
    bit [127:0] records[$];
    byte unsigned nal[$];
    bit bits[$];
    int last_mb;
    int stop;
    string code;
    string label;
    ez_job job;
    slice.gen_seed = $urandom;
    slice.entropy = 1;
    slice.slice_type = EZ_SLICE_I;
    slice.qp = $urandom_range(40, 16);
    slice.chroma = element == 3 ? 1 : $urandom_range(1);
    slice.t8x8 = $urandom_range(1);
    slice.idr = $urandom_range(1);
    slice.nal_ref_idc = slice.idr ? 3 : $urandom_range(3);
    slice.width = $urandom_range(6, 2);
    slice.height = $urandom_range(3, 1);
    slice.first_mb = left_count >= 0 ? 0 : $urandom_range(slice.pic_size() - 1);
    slice.mb_count = left_count >= 0 ? 2 : 1;
    last_mb = slice.first_mb + slice.mb_count - 1;

    if (left_count >= 0) begin
      int levels[$];
      for (int j = 0; j < left_count; j++) levels.push_back($urandom_range(1) ? 2 : -3);
      records.push_back(mb_header(0, 0, 2, $urandom_range(4) - 2, 1));
      records.push_back(predicted_modes());
      push_block(records, EZ_CAT_LUMA_4X4, 5, (64'h1 << left_count) - 1, levels, 0);
    end
    case (element)
      0: begin
        int nc = left_count > 0 ? left_count : 0;
        string empty[4] = '{"1", "11", "1111", "000011"};
        records.push_back(mb_header(last_mb, 3, 0, 0, 0));
        code = empty[nc < 2 ? 0 : nc < 4 ? 1 : nc < 8 ? 2 : 3];
      end
      1: begin
        string single[16] = '{"1", "011", "010", "0011", "0010", "00011", "00010", "000011",
                              "000010", "0000011", "0000010", "00000011", "00000010",
                              "000000011", "000000010", "000000001"};
        records.push_back(mb_header(last_mb, 3, 0, 0, 1));
        push_block(records, EZ_CAT_LUMA_DC, 0, 64'h1 << position, '{random_one()}, 0);
        code = single[position];
      end
      2: begin
        int run = 14 - position;
        records.push_back(mb_header(last_mb, 3, 0, 0, 1));
        push_block(records, EZ_CAT_LUMA_DC, 0, (64'h1 << 15) | (64'h1 << position),
                   '{random_one(), random_one()}, 0);
        if (run <= 6) begin
          bit [2:0] value = 7 - run;
          code = $sformatf("%b", value);
        end else begin
          code = "1";
          repeat (run - 4) code = {"0", code};
        end
      end
      default: begin
        records.push_back(mb_header(last_mb, 7, 0, 0, 1));
        push_block(records, EZ_CAT_CHROMA_DC, 1, 64'hf, '{1, random_one(), random_one(),
                                                          random_one()}, 0);
        code = "1";
      end
    endcase
    label = $sformatf("refused%0d_left%0d_at%0d", element, left_count, distance);
    if (!model_nal(slice, records, nal)) begin
      ez_log::error($sformatf("%s: the model refuses the source of %s", name, label));
      return null;
    end
    nal_bits(nal, bits);
    stop = stop_bit(bits);
    if (!bits_match(bits, stop - code.len(), code)) begin
      ez_log::error($sformatf("%s: the source of %s does not end in %s", name, label, code));
      return null;
    end
    replace_tail(nal, stop - code.len(), padded(refused, distance));
    job = decode_changed(slice, nal, -1, 0, label, $urandom_range(1));
    expect_outcome(job, EZ_ST_DEC_SYNTAX, last_mb, slice.first_mb);
    expect_source(job, records, last_mb, slice.first_mb);
    return job;
  endfunction

  function void refused_cases(ref ez_job cases[$]);
    // Codes that begin no coeff_token of nC 0 to 1, 2 to 3, 4 to 7 and 8 up. The chroma DC table
    // of 4:2:0 holds every pattern, and 4:2:2 is refused by the descriptor checks.
    string holes[5] = '{"000000000000000", "0000000000000", "0000000000", "000010", "000111"};
    int low[5] = '{1, 2, 4, 8, 8};
    int high[5] = '{1, 3, 7, 16, 16};
    int totals[5] = '{9, 12, 16, 17, 18};
    int runs[5] = '{11, 14, 16, 17, 18};
    int longest = ez_model_level_prefix_max(8, 0);
    string zeros = "";
    for (int distance = 16; distance <= 18; distance++) begin
      cases.push_back(refused_case(0, -1, 0, distance, holes[0]));
      foreach (holes[i])
      cases.push_back(refused_case(0, $urandom_range(high[i], low[i]), 0, distance, holes[i]));
    end
    foreach (holes[i])
    cases.push_back(refused_case(0, $urandom_range(high[i], low[i]), 0, 16, holes[i]));
    foreach (totals[i])
    cases.push_back(refused_case(1, random_left(), $urandom_range(15), totals[i], "000000000"));
    foreach (runs[i])
    cases.push_back(refused_case(2, random_left(), $urandom_range(14), runs[i], "00000000000"));
    repeat (longest + 1) zeros = {zeros, "0"};
    for (int extra = 0; extra < 3; extra++)
    cases.push_back(refused_case(3, random_left(), 0, longest + 1 + extra, zeros));
  endfunction

  // No left MB, or a left block of 1 to 16 levels
  function int random_left();
    return $urandom_range(3) == 0 ? -1 : $urandom_range(16, 1);
  endfunction

  // RUN
  task post_legal();
    ez_slice slice = il_slice(1 + legal_posted % 2, EZ_SLICE_P, legal_posted % 2);
    ez_job legal = env.decode_job(slice, legal_posted % 3 == 0);
    legal.write_out = 0;
    env.post(legal.stream ? dec_stream_q : dec_memory_q, legal);
    legal_posted++;
  endtask

  virtual task body();
    ez_job cases[$];
    setup_queues();
    case (name)
      "dec_rules_held": held_cases(cases);
      "dec_rules_pair_cap": pair_cap_cases(cases);
      "dec_rules_refused": refused_cases(cases);
      default: ez_log::error($sformatf("no decode rule test %s", name));
    endcase
    foreach (cases[i]) begin
      int q;
      if (cases[i] == null) continue;
      q = cases[i].stream ? dec_stream_q : dec_memory_q;
      $display("%s case %s on queue %0d: status %h, err_mb %0d, mb_count %0d, out_cap %0d", name,
               cases[i].name, q, cases[i].status, cases[i].err_mb, cases[i].mb_count,
               cases[i].stream ? -1 : cases[i].out_cap());
      env.post(q, cases[i]);
      errors_posted++;
      if (i % 4 == 3) post_legal();
    end
    env.wait_done(max_cycles * 8);

    foreach (cases[i])
    if (cases[i] != null && cases[i].done &&
        (cases[i].completion[EZ_C_STATUS+:8] != cases[i].status ||
         cases[i].completion[EZ_C_ERR_MB+:18] != cases[i].err_mb ||
         cases[i].completion[EZ_C_MB_COUNT+:18] != cases[i].mb_count))
      $display("%s: %s completed with status %h, err_mb %0d, mb_count %0d, the model %h, %0d, %0d",
               name, cases[i].name, cases[i].completion[EZ_C_STATUS+:8],
               cases[i].completion[EZ_C_ERR_MB+:18], cases[i].completion[EZ_C_MB_COUNT+:18],
               cases[i].status, cases[i].err_mb, cases[i].mb_count);
    $display("%s: %0d cases posted, %0d outcomes checked against the specification, %0d differ",
             name, errors_posted, cases_checked, outcome_errors);
  endtask
endclass

function automatic ez_test make_dec_rules_test(string name, ez_env env);
  ez_test_dec_rules rules = new(env, name);
  return rules;
endfunction
