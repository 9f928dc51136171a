// Covergroups of the syntax that the scoreboard checked.
class ez_syntax_cover;
  // Items are the model's syntax counts (EZ_SYN_*) of records that the RTL coded or decoded and
  // that matched the model.
  covergroup syntax_cg with function sample (bit decode, int item);
    direction: coverpoint decode {
      bins encoded = {0};
      bins decoded = {1};
    }
    syntax: coverpoint item {
      bins coeff_token_nc[] = {[0 : 4]};  // nC 0-1, 2-3, 4-7, 8 up, chroma DC
      bins nc_unavailable_neighbor = {5};
      bins nc_skipped_neighbor = {6};
      bins nc_pcm_neighbor = {7};
      bins level_prefix_15 = {8};
      bins level_prefix_16 = {9};
      bins trailing_one_negative = {10};
      bins trailing_one_positive = {11};
      bins chroma_dc_total_zeros[] = {[12 : 15]};
      bins p_mb_type[] = {[16 : 20]};
      bins b_mb_type[] = {[21 : 43]};
      bins p_sub_mb_type[] = {[44 : 47]};
      bins b_sub_mb_type[] = {[48 : 60]};
      bins one_reference = {61};
      bins ref_idx_1_of_2 = {62};
      bins ref_idx_nonzero_of_16 = {63};
      bins ref_idx_15_of_16 = {64};
      bins mvd_suffix_past_1024 = {65};
    }
    direction_syntax: cross direction, syntax;
  endgroup

  // Decode failures of inter slices whose status and err_mb matched the model.
  covergroup decode_error_cg with function sample (int slice_type, bit [7:0] status);
    slice: coverpoint slice_type {
      bins p = {EZ_SLICE_P};
      bins b = {EZ_SLICE_B};
    }
    failure: coverpoint status {
      bins syntax_error = {EZ_ST_DEC_SYNTAX};
      bins truncated = {EZ_ST_DEC_TRUNC};
      bins overrun = {EZ_ST_DEC_OVERRUN};
      bins out_overflow = {EZ_ST_DEC_OUT_OVERFLOW};
      bins start_code = {EZ_ST_DEC_START_CODE};
      bins nal_header = {EZ_ST_DEC_NAL_HDR};
    }
    slice_failure: cross slice, failure;
  endgroup

  function new();
    syntax_cg = new();
    decode_error_cg = new();
  endfunction
endclass
