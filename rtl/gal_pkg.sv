package gal_pkg;

  // verilator lint_off UNUSEDPARAM
  // a build need not use every shared constant

  // build, each base size overridable by a define for the layout builds
`ifndef GAL_DEC_LOG_N_MAX
  `define GAL_DEC_LOG_N_MAX 9
`endif
`ifndef GAL_ENC_LOG_N_MAX
  `define GAL_ENC_LOG_N_MAX 10
`endif
`ifndef GAL_LIST_MAX
  `define GAL_LIST_MAX 8
`endif
`ifndef GAL_NODE_MAX
  `define GAL_NODE_MAX 32
`endif
`ifndef GAL_FG_WIDTH
  `define GAL_FG_WIDTH 64
`endif
`ifndef GAL_ENGINE_COUNT
  `define GAL_ENGINE_COUNT 2
`endif
`ifndef GAL_UCI_DECODE
  `define GAL_UCI_DECODE 0
`endif

  // uplink decoding needs the uplink nmax of 10, and no downlink code is longer than 512, so a
  // build takes a decoder N of 1,024 exactly when it decodes uplink codes. gal_cons ranks the
  // decoder's positions from the encoder's reliability table
  function automatic int unsigned uci_decode_checked(input int unsigned uci_decode,
                                                     input int unsigned dec_log_n_max,
                                                     input int unsigned enc_log_n_max);
    if (uci_decode > 1) begin
      $fatal(1, "gal_pkg: GAL_UCI_DECODE is %0d, and only 0 or 1 is supported", uci_decode);
    end
    if (dec_log_n_max < 5 || dec_log_n_max > 10) begin
      $fatal(1, "gal_pkg: GAL_DEC_LOG_N_MAX is %0d, outside 5 to 10", dec_log_n_max);
    end
    if (uci_decode == 1 && dec_log_n_max != 10) begin
      $fatal(1, "gal_pkg: GAL_UCI_DECODE needs GAL_DEC_LOG_N_MAX of 10, not %0d", dec_log_n_max);
    end
    if (uci_decode == 0 && dec_log_n_max > 9) begin
      $fatal(1, "gal_pkg: GAL_DEC_LOG_N_MAX of %0d needs GAL_UCI_DECODE", dec_log_n_max);
    end
    if (dec_log_n_max > enc_log_n_max) begin
      $fatal(1, "gal_pkg: GAL_DEC_LOG_N_MAX of %0d exceeds GAL_ENC_LOG_N_MAX of %0d",
             dec_log_n_max, enc_log_n_max);
    end
    return uci_decode;
  endfunction

  localparam int unsigned UciDecode =
      uci_decode_checked(`GAL_UCI_DECODE, `GAL_DEC_LOG_N_MAX, `GAL_ENC_LOG_N_MAX);
  localparam int unsigned DecLogNMin = 5;
  localparam int unsigned DecLogNMax = `GAL_DEC_LOG_N_MAX;
  localparam int unsigned DecNMax = 1 << DecLogNMax;

  // downlink codes keep their nmax of 9 in a build that decodes longer uplink codes
  localparam int unsigned DciLogNMax = (DecLogNMax < 9) ? DecLogNMax : 9;
  localparam int unsigned DciNMax = 1 << DciLogNMax;
  localparam int unsigned EncLogNMax = `GAL_ENC_LOG_N_MAX;
  localparam int unsigned EncNMax = 1 << EncLogNMax;
  localparam int unsigned LogNW = 4;
  localparam int unsigned ListMax = `GAL_LIST_MAX;
  localparam int unsigned ListIdxW = (ListMax > 1) ? $clog2(ListMax) : 1;
  localparam int unsigned ListLogW = (ListMax > 2) ? $clog2($clog2(ListMax) + 1) : 1;
  localparam int unsigned CandPerPath = 4;
  localparam int unsigned CandMax = CandPerPath * ListMax;

  // a candidate number is its path above its number within the path. a one-path build keeps
  // the path as a zero bit, so every stage reads the parent from the same field
  localparam int unsigned CandIdxW = $clog2(CandPerPath) + ListIdxW;
  localparam int unsigned NodeMax = `GAL_NODE_MAX;
  localparam int unsigned NodeLogMax = $clog2(NodeMax);
  localparam int unsigned FgWidth = `GAL_FG_WIDTH;
  localparam int unsigned FgLogWidth = $clog2(FgWidth);

  // number formats
  localparam int unsigned ChLlrW = 6;
  localparam int unsigned LlrW = 8;
  localparam int signed LlrMaxVal = 127;
  localparam int unsigned PmW = 12;
  localparam int unsigned PmMaxVal = (1 << PmW) - 1;
  localparam int unsigned AbsPmW = 20;

  // abandonment: 16 fraction bits of threshold, reliability sums of node llr magnitudes
  localparam int unsigned AbandonW = 16;
  localparam int unsigned AbandonFracBits = 16;
  localparam int unsigned RelW = 16;
  localparam int unsigned DecidedW = DecLogNMax + 1;

  // code sizes
  localparam int unsigned DciAMax = 140;
  localparam int unsigned DciAW = 8;
  localparam int unsigned DciCrcW = 24;
  localparam int unsigned DciKMax = DciAMax + DciCrcW;
  localparam int unsigned DciKW = 8;
  localparam int unsigned PayloadW = 160;
  localparam int unsigned EMax = 8192;
  localparam int unsigned EW = 14;
  localparam int unsigned RntiMax = 4;
  localparam int unsigned RntiW = 16;
  localparam int unsigned RntiIdxW = 2;
  localparam int unsigned RntiCountW = 3;
  localparam int unsigned UciAMin = 12;
  localparam int unsigned UciAMax = 1706;
  localparam int unsigned UciAW = 11;
  localparam int unsigned ThresholdW = 32;

  // blind search
  localparam int unsigned CceLlrs = 108;
  localparam int unsigned CceBytes = 128;
  localparam int unsigned CceMax = 256;
  localparam int unsigned CceIdxW = 8;
  localparam int unsigned CceCountW = 9;
  localparam int unsigned AggLevelW = 5;
  localparam int unsigned CandListMax = 64;
  localparam int unsigned CandListIdxW = 6;
  localparam int unsigned CandListCountW = 7;
  localparam int unsigned HitCountW = 16;

  // axi
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiBeatBytes = AxiDataW / 8;
  localparam int unsigned AxiReadsMax = 8;
  localparam int unsigned AxilAddrW = 12;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned AxilStrbW = AxilDataW / 8;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } gal_axi_resp_e;

  // rings
  localparam int unsigned RingCount = 4;
  localparam int unsigned RingIdxW = 2;
  localparam int unsigned RingLogSizeMax = 12;
  localparam int unsigned SlotW = 16;
  localparam int unsigned TagW = 32;
  localparam int unsigned CycleCountW = 32;
  localparam int unsigned DescBytes = 64;
  localparam int unsigned DescBeats = DescBytes / AxiBeatBytes;
  localparam int unsigned CplBytes = 16;
  localparam int unsigned HitBytes = 32;

  // descriptor, byte 0 at bit 0
  typedef enum logic [7:0] {
    OP_DECODE = 8'h01,
    OP_SEARCH = 8'h02,
    OP_ENCODE = 8'h03
  } gal_opcode_e;

  typedef struct packed {
    logic [63:0] reserved_56;
    logic [RntiMax-1:0][RntiW-1:0] rnti;
    logic [ThresholdW-1:0] threshold;
    logic [15:0] reserved_42;
    logic [15:0] cand_count;
    logic [15:0] cce_count;
    logic [15:0] size1;
    logic [15:0] a_len;
    logic [15:0] e_len;
    logic [63:0] cand_addr;
    logic [63:0] dst_addr;
    logic [63:0] src_addr;
    logic [TagW-1:0] tag;
    logic [7:0] reserved_3;
    logic [7:0] rnti_count;
    logic [7:0] list_log2;
    logic [7:0] opcode;
  } gal_desc_t;

  typedef enum logic [7:0] {
    STATUS_OK         = 8'h00,
    STATUS_BAD_DESC   = 8'h01,
    STATUS_DESC_FETCH = 8'h02,
    STATUS_BUS_ERR    = 8'h03,
    STATUS_ABORTED    = 8'h04
  } gal_status_e;

  typedef struct packed {
    logic [CycleCountW-1:0] cycles;
    logic [15:0] reserved_10;
    logic [HitCountW-1:0] hit_count;
    logic [7:0] status;
    logic phase;
    logic [4:0] reserved_6;
    logic [RingIdxW-1:0] ring;
    logic [SlotW-1:0] slot;
    logic [TagW-1:0] tag;
  } gal_cpl_t;

  typedef struct packed {
    logic [PayloadW-1:0] payload;
    logic [7:0] agg_level;
    logic [7:0] start_cce;
    logic [15:0] cand_index;
    logic [7:0] a_len;
    logic [7:0] rnti_index;
    logic [RntiW-1:0] rnti;
    logic [31:0] abs_metric;
  } gal_hit_t;

  typedef struct packed {
    logic [15:0] reserved_2;
    logic [7:0]  agg_level;
    logic [7:0]  start_cce;
  } gal_cand_entry_t;

  // job hand-off from gal_host to the engines
  typedef struct packed {
    gal_desc_t desc;
    logic [RingIdxW-1:0] ring;
    logic [SlotW-1:0] slot;
  } gal_job_t;

  typedef struct packed {
    logic [RingIdxW-1:0] ring;
    gal_status_e status;
    logic [HitCountW-1:0] hit_count;
  } gal_job_done_t;

  // dma client streams
  localparam int unsigned DmaReqBeatsW = 10;

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [DmaReqBeatsW-1:0] beats;
  } gal_dma_req_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic last;
    logic err;
  } gal_dma_rd_beat_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic last;
  } gal_dma_wr_beat_t;

  localparam int unsigned GatherLanes = 16;
  localparam int unsigned GatherLaneIdxW = 5;

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic cce_mode;
    logic [EW-1:0] llr_count;
  } gal_gather_req_t;

  typedef struct packed {
    logic [GatherLanes-1:0][ChLlrW-1:0] llr;
    logic [GatherLaneIdxW-1:0] count;
    logic last;
    logic err;
  } gal_llr_beat_t;

  // elaboration stops at an engine count other than 1 or 2
  function automatic int unsigned engine_count_checked(input int unsigned count);
    if (count < 1 || count > 2) begin
      $fatal(1, "gal_pkg: GAL_ENGINE_COUNT is %0d, and only 1 or 2 list engines are supported",
             count);
    end
    return count;
  endfunction

  // list engines, each with two buffer pairs of its own: pair p belongs to engine p / 2
  localparam int unsigned EngineCount = engine_count_checked(`GAL_ENGINE_COUNT);
  localparam int unsigned EngineIdxW = (EngineCount > 1) ? $clog2(EngineCount) : 1;
  localparam int unsigned PairsPerEngine = 2;
  localparam int unsigned PairCount = PairsPerEngine * EngineCount;
  localparam int unsigned PairIdxW = $clog2(PairCount);
  localparam int unsigned EnginePairW = (PairsPerEngine > 1) ? $clog2(PairsPerEngine) : 1;
  localparam int unsigned VerdictSlots = 8;
  localparam int unsigned VerdictIdxW = $clog2(VerdictSlots);

  // decoder front end
  localparam int unsigned HypTagW = 8;
  localparam int unsigned SchedDepth = DecNMax;
  localparam int unsigned SchedAddrW = DecLogNMax;
  localparam int unsigned SchedCountW = DecLogNMax + 1;
  localparam int unsigned RootRows = (DecNMax > FgWidth) ? DecNMax / FgWidth : 1;
  localparam int unsigned RootRowW = (RootRows > 1) ? $clog2(RootRows) : 1;

  typedef enum logic [1:0] {
    RM_REPETITION = 2'd0,
    RM_PUNCTURING = 2'd1,
    RM_SHORTENING = 2'd2
  } gal_rm_mode_e;

  typedef enum logic [3:0] {
    NODE_RATE0 = 4'd0,
    NODE_RATE1 = 4'd1,
    NODE_REP   = 4'd2,
    NODE_SPC   = 4'd3,
    NODE_TYPE1 = 4'd4,
    NODE_TYPE2 = 4'd5,
    NODE_TYPE3 = 4'd6,
    NODE_TYPE4 = 4'd7,
    NODE_TYPE5 = 4'd8
  } gal_node_class_e;

  typedef struct packed {
    logic [LogNW-1:0] level;
    logic [DecLogNMax-1:0] index;
    gal_node_class_e node_class;
  } gal_sched_rec_t;

  typedef struct packed {
    logic [HypTagW-1:0] tag;
    logic [LogNW-1:0] n_log2;
    gal_rm_mode_e mode;
    logic [DciKW-1:0] k;
    logic [DciAW-1:0] a;
    logic [EW-1:0] e;
    logic [RntiMax-1:0][RntiW-1:0] rnti;
    logic [RntiCountW-1:0] rnti_count;
    logic [ListLogW-1:0] list_log2;
    logic [AbandonW-1:0] threshold;
    logic [SchedCountW-1:0] node_count;
  } gal_hyp_ctx_t;

  typedef struct packed {
    logic [DciAW-1:0] a;
    logic [EW-1:0] e;
  } gal_code_req_t;

  typedef struct packed {
    logic [LogNW-1:0] n_log2;
    gal_rm_mode_e mode;
    logic valid_code;
  } gal_code_rsp_t;

  typedef struct packed {
    logic [PairIdxW-1:0] buffer;
    gal_hyp_ctx_t ctx;
  } gal_build_req_t;

  typedef struct packed {
    logic [PairIdxW-1:0] buffer;
    logic [HypTagW-1:0]  tag;
  } gal_buf_done_t;

  typedef struct packed {
    logic [PairIdxW-1:0] buffer;
    logic [HypTagW-1:0] tag;
    logic [LogNW-1:0] n_log2;
    gal_rm_mode_e mode;
    logic [EW-1:0] e;
  } gal_fill_req_t;

  typedef struct packed {
    logic [PairIdxW-1:0] buffer;
    logic [HypTagW-1:0] tag;
    logic err;
  } gal_fill_done_t;

  // list engine
  typedef struct packed {
    logic [EnginePairW-1:0] buffer;
    logic [HypTagW-1:0] tag;
    logic [ListLogW-1:0] list_log2;
  } gal_engine_start_t;

  typedef struct packed {
    logic valid;
    logic [PmW-1:0] metric;
  } gal_cand_t;

  typedef struct packed {
    gal_cand_t [CandMax-1:0] cand;
    logic [ListLogW-1:0] list_log2;
    logic node_last;
  } gal_cand_set_t;

  typedef struct packed {
    logic [ListMax-1:0] valid;
    logic [ListMax-1:0][CandIdxW-1:0] source;
    logic [ListMax-1:0][PmW-1:0] metric;
    logic [PmW-1:0] min_metric;
    logic node_last;
  } gal_survivors_t;

  typedef struct packed {
    logic [ListMax-1:0][NodeMax-1:0] u;
    logic [NodeMax-1:0] info_mask;
    logic [NodeLogMax:0] size;
    logic [DecLogNMax-1:0] bit_base;
    logic decode_last;
  } gal_node_bits_t;

  // reliability of the node for each slot that enters it, and the positions decided after it
  typedef struct packed {
    logic [ListMax-1:0][RelW-1:0] rel;
    logic [DecidedW-1:0] decided;
  } gal_node_rel_t;

  typedef struct packed {
    logic [EnginePairW-1:0] buffer;
    logic [HypTagW-1:0] tag;
    logic hit;
    logic aborted;
    logic [RntiIdxW-1:0] rnti_index;
    logic [AbsPmW-1:0] abs_metric;
    logic [PayloadW-1:0] payload;
  } gal_verdict_t;

  // cons: node classes the schedule may emit, bit c for gal_node_class_e code c
  localparam logic [8:0] ConsClassEnable = 9'h1FF;

  // sort
  localparam int unsigned SortLatency = 3;

  // crc. K is at most N, so a build below N = 256 holds fewer information bits
  localparam logic [DciCrcW-1:0] CrcPoly = 24'hB2B117;
  localparam int unsigned CrcKMax = (DciKMax < DecNMax) ? DciKMax : DecNMax;
  localparam int unsigned CrcAMax = CrcKMax - DciCrcW;
  localparam int unsigned CrcColRomDepth = CrcKMax;
  localparam int unsigned CrcLanes = 8;
  localparam int unsigned CrcChunks = (CrcKMax + CrcLanes - 1) / CrcLanes;
  localparam int unsigned CrcChunkBufDepth = 4;
  localparam int unsigned CrcBitsW = CrcChunks * CrcLanes;

  // the chunk count itself must fit, because a code whose K is a build's N fills every chunk
  localparam int unsigned CrcChunkW = $clog2(CrcChunks + 1);

  // payload positions of the output stage. a smaller build sets at most its A, and the full
  // build keeps the whole field
  localparam int unsigned CrcPayloadW = (CrcKMax < DciKMax) ? CrcAMax : PayloadW;

  typedef enum logic [2:0] {
    CRC_OP_START = 3'd0,
    CRC_OP_MAP   = 3'd1,
    CRC_OP_BITS  = 3'd2,
    CRC_OP_END   = 3'd3,
    CRC_OP_REL   = 3'd4
  } gal_crc_op_e;

  // one node bits group (CrcLanes u positions), a survivor map, a node's reliabilities, or a
  // decode boundary
  typedef struct packed {
    gal_crc_op_e kind;
    gal_survivors_t surv;
    gal_node_rel_t rel;
    logic [CrcLanes-1:0] info;
    logic [CrcLanes-1:0] crc;
    logic [CrcLanes-1:0][DciCrcW-1:0] col;
    logic [ListMax-1:0][CrcLanes-1:0] u;
    logic [CrcChunkW-1:0] chunk;
    logic [2*CrcLanes-1:0][CrcLanes-1:0] place;
    logic group_last;
    logic aborted;
  } gal_crc_op_t;

  typedef struct packed {
    logic [EnginePairW-1:0] buffer;
    logic [HypTagW-1:0] tag;
    logic [DciAW-1:0] a;
    logic [DciKW-1:0] k;
    logic aborted;
    logic hit;
    logic [RntiMax-1:0] rnti_mask;
    logic [PmW-1:0] metric;
    logic [AbsPmW-1:0] acc;
    logic [CrcBitsW-1:0] bits;
  } gal_crc_winner_t;

  // tree
  localparam int unsigned LlrLevels = DecLogNMax;
  localparam int unsigned StepCountW = 12;
  localparam int unsigned FgChunkW = RootRowW;
  localparam int unsigned FgChunkSelW = (RootRows > 2) ? $clog2(RootRows) - 1 : 1;

  // LLR stage memory of a path: the levels from FgLogWidth up to DecLogNMax - 1 take
  // 2^(level - FgLogWidth) rows each, top level first, and the levels below FgLogWidth share
  // the last row, level l in lanes 2^l to 2^(l+1) - 1
  localparam int unsigned LlrRows = (DecLogNMax > FgLogWidth) ? RootRows : 2;
  localparam int unsigned LlrRowW = $clog2(LlrRows);
  localparam int unsigned LlrPackedRow = LlrRows - 1;

  function automatic logic [LlrRowW-1:0] llr_level_row(input logic [LogNW-1:0] level,
                                                       input logic [FgChunkW-1:0] chunk);
    logic [LlrRowW-1:0] row;
    row = LlrRowW'(LlrPackedRow);
    for (int l = FgLogWidth; l < DecLogNMax; l++) begin
      if (level == LogNW'(l)) begin
        row = LlrRowW'(LlrRows - (2 << (l - FgLogWidth))) + LlrRowW'(chunk);
      end
    end
    return row;
  endfunction

  // rows of a level above FgLogWidth, and the offset of its upper half
  function automatic logic [LlrRowW-1:0] llr_level_half(input logic [LogNW-1:0] level);
    logic [LlrRowW-1:0] half;
    half = '0;
    for (int l = FgLogWidth + 1; l < DecLogNMax; l++) begin
      if (level == LogNW'(l)) begin
        half = LlrRowW'(1 << (l - FgLogWidth - 1));
      end
    end
    return half;
  endfunction

  typedef enum logic [1:0] {
    FG_OP_F    = 2'd0,
    FG_OP_G    = 2'd1,
    FG_OP_PASS = 2'd2
  } gal_fg_op_e;

  typedef struct packed {
    gal_fg_op_e op;
    logic [LogNW-1:0] level;
    logic [FgChunkW-1:0] chunk;
    logic from_root;
    logic fwd_a;
    logic fwd_b;
    logic to_node;
    logic first_beat;
    logic last_beat;
  } gal_fg_op_t;

  typedef struct packed {
    gal_node_class_e node_class;
    logic [LogNW-1:0] level;
    logic [DecLogNMax-1:0] bit_base;
    logic [ListLogW-1:0] list_log2;
    logic decode_last;
  } gal_node_cmd_t;

  // uplink encoder construction service
  localparam int unsigned EncMaskBeat = 64;

  typedef struct packed {
    logic [LogNW-1:0] n_log2;
    logic [UciAW-1:0] k;
    logic [EW-1:0] e;
    gal_rm_mode_e mode;
    logic [1:0] pc_count;
    logic pc_wm;
  } gal_enc_cons_req_t;

  typedef struct packed {
    logic [EncMaskBeat-1:0] frozen;
    logic [EncMaskBeat-1:0] pc;
    logic last;
  } gal_enc_mask_beat_t;

  // enc
  localparam int unsigned UciEW = 15;
  localparam int unsigned EncKW = 10;
  localparam int unsigned EncChunks = EncNMax / EncMaskBeat;
  localparam int unsigned EncChunkW = (EncChunks > 1) ? $clog2(EncChunks) : 1;
  // a segment holds fewer payload bits than its N, so it takes at most N / 128 beats
  localparam int unsigned EncSegBeats = (EncNMax / AxiDataW > 2) ? EncNMax / AxiDataW : 2;
  localparam int unsigned EncSegBeatW = $clog2(EncSegBeats);
  localparam int unsigned EncRowsMax = 128;
  localparam int unsigned EncRowW = 8;
  localparam int unsigned EncLanes = 32;
  localparam logic [10:0] UciCrc6Poly = 11'h021;
  localparam logic [10:0] UciCrc11Poly = 11'h621;

  typedef struct packed {
    logic [AxiAddrW-1:0] dst_addr;
    logic [UciEW-1:0] e_uci;
    logic [EW-1:0] e_seg;
    logic [EncRowW-1:0] rows;
    logic [LogNW-1:0] n_log2;
    gal_rm_mode_e mode;
    logic two_seg;
    logic [RingIdxW-1:0] ring;
    logic skip;
  } gal_enc_out_job_t;

  typedef struct packed {
    logic fail;
    gal_status_e status;
    logic buffer;
    logic last;
  } gal_enc_seg_evt_t;

  // srch
  localparam int unsigned SrchJobSlots = 4;
  localparam int unsigned SrchJobIdxW = 2;
  localparam int unsigned SrchPairs = PairCount;
  localparam int unsigned CandPerBeat = AxiBeatBytes / 4;

  typedef struct packed {
    logic search;
    logic [ListLogW-1:0] list_log2;
    logic [RntiCountW-1:0] rnti_count;
    logic [RntiMax-1:0][RntiW-1:0] rnti;
    logic [AxiAddrW-1:0] src_addr;
    logic [AxiAddrW-1:0] dst_addr;
    logic [AxiAddrW-1:0] cand_addr;
    logic [EW-1:0] e_len;
    logic [DciAW-1:0] size0;
    logic [DciAW-1:0] size1;
    logic [CceCountW-1:0] cce_count;
    logic [CandListCountW-1:0] cand_count;
    logic [ThresholdW-1:0] threshold;
    logic [RingIdxW-1:0] ring;
  } gal_srch_job_t;

  typedef struct packed {
    logic [SrchJobIdxW-1:0] job;
    logic [HypTagW-1:0] tag;
    logic [CandListIdxW-1:0] cand_index;
    logic [CceIdxW-1:0] start_cce;
    logic [AggLevelW-1:0] agg_level;
    logic [DciAW-1:0] a;
    logic [EW-1:0] e;
    logic cand_last;
  } gal_srch_hyp_t;

  // dma
  localparam int unsigned DmaWindowBeats = 16;
  localparam int unsigned DmaBeatIdxW = 4;
  localparam int unsigned DmaBurstW = 5;
  localparam int unsigned DmaPages = 16;
  localparam int unsigned DmaPageIdxW = 4;
  localparam int unsigned DmaPageBeats = 8;
  localparam int unsigned DmaPageBeatIdxW = 3;
  localparam int unsigned DmaPageCountW = 5;
  localparam int unsigned DmaTagCountW = 4;
  localparam int unsigned DmaBufDepth = DmaPages * DmaPageBeats;
  localparam int unsigned DmaBufAddrW = DmaPageIdxW + DmaPageBeatIdxW;
  localparam int unsigned DmaBeatAddrW = AxiAddrW - 4;
  localparam int unsigned DmaRdChannels = 4;
  localparam int unsigned DmaRdChanW = 2;
  localparam int unsigned DmaWrClients = 3;
  localparam int unsigned DmaWrClientW = 2;
  localparam int unsigned DmaWrRspDepth = 4;
  localparam int unsigned DmaWrBurstCountW = 7;

  typedef enum logic [DmaRdChanW-1:0] {
    DMA_RD_HOST   = 2'd0,
    DMA_RD_SRCH   = 2'd1,
    DMA_RD_ENC    = 2'd2,
    DMA_RD_GATHER = 2'd3
  } gal_dma_rd_chan_e;

  typedef enum logic [DmaWrClientW-1:0] {
    DMA_WR_HOST = 2'd0,
    DMA_WR_SRCH = 2'd1,
    DMA_WR_ENC  = 2'd2
  } gal_dma_wr_client_e;

  typedef struct packed {
    logic [DmaBeatAddrW-1:0] beat_addr;
    logic [DmaBurstW-1:0] beats;
    logic [GatherLaneIdxW-1:0] tail_lanes;
    logic req_last;
  } gal_dma_burst_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [GatherLaneIdxW-1:0] lanes;
    logic last;
    logic err;
  } gal_dma_buf_beat_t;

  // host
  localparam logic [AxilDataW-1:0] RegIdValue = 32'h4741_4C53;
  localparam logic [AxilDataW-1:0] RegBuildValue = {
    12'h0, 4'(EngineCount), 4'(RingCount), 4'(ListMax), 4'(EncLogNMax), 4'(DecLogNMax)
  };
  localparam logic [AxilAddrW-1:0] RegId = 12'h000;
  localparam logic [AxilAddrW-1:0] RegBuild = 12'h004;
  localparam logic [AxilAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [AxilAddrW-1:0] RegStatus = 12'h00C;
  localparam logic [AxilAddrW-1:0] RegIrqStatus = 12'h010;
  localparam logic [AxilAddrW-1:0] RegIrqEnable = 12'h014;
  localparam logic [AxilAddrW-1:0] RegCoalCount = 12'h018;
  localparam logic [AxilAddrW-1:0] RegCoalTimer = 12'h01C;
  localparam logic [AxilAddrW-1:0] RegCplBaseLo = 12'h020;
  localparam logic [AxilAddrW-1:0] RegCplBaseHi = 12'h024;
  localparam logic [AxilAddrW-1:0] RegCplSize = 12'h028;
  localparam logic [AxilAddrW-1:0] RegCplHead = 12'h02C;
  localparam logic [AxilAddrW-1:0] RegCplTail = 12'h030;
  localparam logic [AxilAddrW-1:0] RegJobsDone = 12'h034;
  localparam logic [AxilAddrW-1:0] RegRingFirst = 12'h100;
  localparam int unsigned RegRingStride = 'h20;
  localparam logic [4:0] RingRegBaseLo = 5'h00;
  localparam logic [4:0] RingRegBaseHi = 5'h04;
  localparam logic [4:0] RingRegSize = 5'h08;
  localparam logic [4:0] RingRegHead = 5'h0C;
  localparam logic [4:0] RingRegTail = 5'h10;
  localparam logic [4:0] RingRegCtrl = 5'h14;
  localparam logic [4:0] RingRegStatus = 5'h18;
  localparam int unsigned HostInflightMax = 2;
  localparam int unsigned HostCplDepth = 8;

  // verilator lint_on UNUSEDPARAM

endpackage
