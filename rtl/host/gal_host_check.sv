module gal_host_check
  import gal_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      check_valid,
    input  gal_desc_t check_desc,
    output logic      result_valid,
    output logic      result_bad
);

  localparam int unsigned LenW = 16;
  localparam int unsigned AddrHighW = 64 - AxiAddrW;
  localparam logic [LenW-1:0] UciSmallMax = 16'd19;
  localparam logic [LenW-1:0] UciSegmentA = 16'd1013;
  localparam logic [LenW-1:0] UciSegmentLongA = 16'd360;
  localparam logic [LenW-1:0] UciSegmentLongE = 16'd1088;
  localparam logic [LenW-1:0] UciSmallOverhead = 16'd9;
  localparam logic [LenW-1:0] UciLargeOverhead = 16'd11;

  typedef struct packed {
    logic op_decode;
    logic op_search;
    logic op_encode;
    logic op_bad;
    logic reserved_bad;
    logic addr_high_bad;
    logic list_bad;
    logic list_nonzero;
    logic rnti_count_bad;
    logic rnti_count_nonzero;
    logic rnti_unused_bad;
    logic rnti_nonzero;
    logic src_align16;
    logic src_align128;
    logic dst_align16;
    logic dst_align32;
    logic cand_align16;
    logic cand_zero;
    logic e_zero;
    logic dci_e_ok;
    logic dci_a_ok;
    logic uci_a_ok;
    logic size1_zero;
    logic size1_ok;
    logic cce_zero;
    logic cce_ok;
    logic cand_count_zero;
    logic cand_count_ok;
    logic threshold_zero;
    logic uci_small;
    logic [LenW-1:0] uci_segment_bits;
    logic [LenW-1:0] uci_segment_e;
  } check_flags_t;

  check_flags_t            flags_d;
  check_flags_t            flags_q;
  logic                    flags_valid_q;
  logic                    result_valid_q;
  logic                    result_bad_q;
  logic                    uci_segmented;
  logic         [  LenW:0] dci_k;
  logic         [  LenW:0] uci_k_total;
  logic                    uci_bad;
  logic                    decode_bad;
  logic                    search_bad;
  logic                    encode_bad;
  logic         [TagW-1:0] unused_tag;

  // field checks
  assign unused_tag = check_desc.tag;
  assign uci_segmented = (check_desc.a_len >= UciSegmentA) ||
      ((check_desc.a_len >= UciSegmentLongA) && (check_desc.e_len >= UciSegmentLongE));
  assign dci_k = {1'b0, check_desc.a_len} + (LenW + 1)'(DciCrcW);

  always_comb begin
    flags_d = '0;

    flags_d.op_decode = (check_desc.opcode == OP_DECODE);
    flags_d.op_search = (check_desc.opcode == OP_SEARCH);
    flags_d.op_encode = (check_desc.opcode == OP_ENCODE);
    flags_d.op_bad = !(flags_d.op_decode || flags_d.op_search || flags_d.op_encode);
    flags_d.reserved_bad = (check_desc.reserved_3 != '0) || (check_desc.reserved_42 != '0) ||
        (check_desc.reserved_56 != '0);
    flags_d.addr_high_bad = (check_desc.src_addr[63-:AddrHighW] != '0) ||
        (check_desc.dst_addr[63-:AddrHighW] != '0) || (check_desc.cand_addr[63-:AddrHighW] != '0);

    flags_d.list_bad = (check_desc.list_log2 > 8'd3);
    flags_d.list_nonzero = (check_desc.list_log2 != '0);
    flags_d.rnti_count_bad = (check_desc.rnti_count == '0) || (check_desc.rnti_count > 8'(RntiMax));
    flags_d.rnti_count_nonzero = (check_desc.rnti_count != '0);
    flags_d.rnti_nonzero = (check_desc.rnti != '0);
    for (int i = 0; i < RntiMax; i++) begin
      if ((check_desc.rnti_count <= 8'(i)) && (check_desc.rnti[i] != '0)) begin
        flags_d.rnti_unused_bad = 1'b1;
      end
    end

    flags_d.src_align16 = (check_desc.src_addr[3:0] == '0);
    flags_d.src_align128 = (check_desc.src_addr[6:0] == '0);
    flags_d.dst_align16 = (check_desc.dst_addr[3:0] == '0);
    flags_d.dst_align32 = (check_desc.dst_addr[4:0] == '0);
    flags_d.cand_align16 = (check_desc.cand_addr[3:0] == '0);
    flags_d.cand_zero = (check_desc.cand_addr == '0);

    flags_d.e_zero = (check_desc.e_len == '0);
    flags_d.dci_e_ok = ({1'b0, check_desc.e_len} >= dci_k) && (check_desc.e_len <= 16'(EMax));
    flags_d.dci_a_ok = (check_desc.a_len >= 16'd1) && (check_desc.a_len <= 16'(DciAMax));
    flags_d.uci_a_ok = (check_desc.a_len >= 16'(UciAMin)) && (check_desc.a_len <= 16'(UciAMax));
    flags_d.size1_zero = (check_desc.size1 == '0);
    flags_d.size1_ok = (check_desc.size1 <= 16'(DciAMax));
    flags_d.cce_zero = (check_desc.cce_count == '0);
    flags_d.cce_ok = (check_desc.cce_count >= 16'd1) && (check_desc.cce_count <= 16'(CceMax));
    flags_d.cand_count_zero = (check_desc.cand_count == '0);
    flags_d.cand_count_ok = (check_desc.cand_count >= 16'd1) &&
        (check_desc.cand_count <= 16'(CandListMax));
    flags_d.threshold_zero = (check_desc.threshold == '0);

    // uci segmentation, a divide by two is a shift
    flags_d.uci_small = (check_desc.a_len <= UciSmallMax);
    flags_d.uci_segment_bits = uci_segmented ? ((check_desc.a_len + 16'd1) >> 1) : check_desc.a_len;
    flags_d.uci_segment_e = uci_segmented ? (check_desc.e_len >> 1) : check_desc.e_len;
  end

  // combine per opcode
  assign uci_k_total = {1'b0, flags_q.uci_segment_bits} +
      {1'b0, (flags_q.uci_small ? UciSmallOverhead : UciLargeOverhead)};
  assign uci_bad = (uci_k_total > {1'b0, flags_q.uci_segment_e}) ||
      (flags_q.uci_segment_e > 16'(EMax));

  assign decode_bad = flags_q.list_bad || flags_q.rnti_count_bad || flags_q.rnti_unused_bad ||
      !flags_q.src_align16 || !flags_q.dst_align32 || !flags_q.cand_zero || !flags_q.dci_e_ok ||
      !flags_q.dci_a_ok || !flags_q.size1_zero || !flags_q.cce_zero || !flags_q.cand_count_zero;

  assign search_bad = flags_q.list_bad || flags_q.rnti_count_bad || flags_q.rnti_unused_bad ||
      !flags_q.src_align128 || !flags_q.dst_align32 || !flags_q.cand_align16 || !flags_q.e_zero ||
      !flags_q.dci_a_ok || !flags_q.size1_ok || !flags_q.cce_ok || !flags_q.cand_count_ok;

  assign encode_bad = flags_q.list_nonzero || flags_q.rnti_count_nonzero || flags_q.rnti_nonzero ||
      !flags_q.src_align16 || !flags_q.dst_align16 || !flags_q.cand_zero || !flags_q.uci_a_ok ||
      uci_bad || !flags_q.size1_zero || !flags_q.cce_zero || !flags_q.cand_count_zero ||
      !flags_q.threshold_zero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_valid_q  <= 1'b0;
      result_valid_q <= 1'b0;
      result_bad_q   <= 1'b0;
    end else begin
      flags_valid_q  <= check_valid;
      result_valid_q <= flags_valid_q;
      if (flags_valid_q) begin
        result_bad_q <= flags_q.op_bad || flags_q.reserved_bad || flags_q.addr_high_bad ||
            (flags_q.op_decode && decode_bad) || (flags_q.op_search && search_bad) ||
            (flags_q.op_encode && encode_bad);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid) begin
      flags_q <= flags_d;
    end
  end

  assign result_valid = result_valid_q;
  assign result_bad   = result_bad_q;

endmodule
