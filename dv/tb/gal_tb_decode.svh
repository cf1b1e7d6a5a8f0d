  // decode and encode cases
  typedef struct {
    int a;
    int e;
    int list_log2;
    int rnti_count;
    logic [RntiMax-1:0][RntiW-1:0] rnti;
    int rnti_index;
    logic [PayloadW-1:0] payload;
    logic [EMax-1:0] code;
  } dec_case_t;

  typedef struct {
    int a;
    int e;
    logic [2047:0] payload;
    logic [16511:0] code;
  } enc_case_t;

  typedef struct {
    bit hit;
    int rnti_index;
    logic [RntiW-1:0] rnti;
    int a;
    int abs_metric;
    logic [PayloadW-1:0] payload;
    int list_steps;
    int nodes;
  } dec_expect_t;

  typedef struct {
    int e;
    logic [16511:0] code;
  } enc_expect_t;

  localparam int LlrClean = 0;
  localparam int LlrAwgn = 1;
  localparam int LlrZero = 2;
  localparam int LlrSaturate = 3;

  localparam byte unsigned Poison = 8'hA5;

  dec_case_t dec_cases[$];
  enc_case_t enc_cases[$];
  dec_expect_t dec_expect[int];
  enc_expect_t enc_expect[int];
  int expect_next;
  int unsigned model_misses;
  int unsigned model_hits;
  longint unsigned job_cycles_seen[int];

  function automatic string case_path(string file);
    string dir;
    if (!$value$plusargs("CASES=%s", dir)) begin
      dir = "build/tb/cases";
    end
    return {dir, "/", file};
  endfunction

  function automatic int load_decode_cases(string file);
    int fd = $fopen(case_path(file), "r");
    dec_cases.delete();
    if (fd == 0) begin
      fail($sformatf("cannot open case file %s", case_path(file)));
      return 0;
    end
    while (!$feof(fd)) begin
      dec_case_t item;
      int r0, r1, r2, r3;
      int got = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %h %h\n", item.a, item.e,
                        item.list_log2, item.rnti_count, r0, r1, r2, r3, item.rnti_index,
                        item.payload, item.code);
      if (got != 11) begin
        if (got > 0) begin
          fail($sformatf("unparsed line %0d in %s", dec_cases.size() + 1, file));
        end
        break;
      end
      item.rnti = {16'(r3), 16'(r2), 16'(r1), 16'(r0)};
      dec_cases.push_back(item);
    end
    $fclose(fd);
    if (dec_cases.size() == 0) begin
      fail($sformatf("no cases in %s", file));
    end
    return dec_cases.size();
  endfunction

  function automatic int load_encode_cases(string file);
    int fd = $fopen(case_path(file), "r");
    enc_cases.delete();
    if (fd == 0) begin
      fail($sformatf("cannot open case file %s", case_path(file)));
      return 0;
    end
    while (!$feof(fd)) begin
      enc_case_t item;
      int got = $fscanf(fd, "%d %d %h %h\n", item.a, item.e, item.payload, item.code);
      if (got != 4) begin
        if (got > 0) begin
          fail($sformatf("unparsed line %0d in %s", enc_cases.size() + 1, file));
        end
        break;
      end
      enc_cases.push_back(item);
    end
    $fclose(fd);
    if (enc_cases.size() == 0) begin
      fail($sformatf("no cases in %s", file));
    end
    return enc_cases.size();
  endfunction

  // demapper for bpsk over awgn with 6-bit llrs
  function automatic byte llr_quantize(real value);
    int q = (value >= 0.0) ? int'(value + 0.5) : -int'(-value + 0.5);
    if (q > 31) q = 31;
    if (q < -32) q = -32;
    return byte'(q);
  endfunction

  function automatic void demap(input logic [EMax-1:0] code, input int e, input int kind,
                                input real sigma, input real scale, output byte llr[EMax]);
    for (int i = 0; i < EMax; i++) begin
      llr[i] = 0;
    end
    for (int i = 0; i < e; i++) begin
      real symbol = code[i] ? -1.0 : 1.0;
      case (kind)
        LlrClean: llr[i] = llr_quantize(symbol * scale);
        LlrAwgn: llr[i] = llr_quantize((symbol + sigma * gauss()) * scale);
        LlrSaturate: llr[i] = code[i] ? -8'sd32 : 8'sd31;
        default: llr[i] = 0;
      endcase
    end
  endfunction

  function automatic void llr_store(addr_t addr, byte llr[EMax], int e);
    for (int i = 0; i < e; i++) begin
      mem_write8(addr + addr_t'(i), byte'(llr[i]) & 8'h3F);
    end
  endfunction

  // expected result of one decode, from the model
  function automatic dec_expect_t model_expect(dec_case_t item, int list_log2, byte llr[EMax]);
    dec_expect_t expected;
    int rnti_index;
    int abs_metric;
    int list_steps;
    int nodes;
    int decided;
    int early_end;
    bit [PayloadW-1:0] payload;
    int verdict = gal_model_decode(item.a, item.e, 1 << list_log2, item.rnti_count,
                                   int'(item.rnti[0]), int'(item.rnti[1]), int'(item.rnti[2]),
                                   int'(item.rnti[3]), int'(ConsClassEnable), 0, llr, rnti_index, abs_metric,
                                   payload, list_steps, nodes, decided, early_end);
    if (verdict < 0) begin
      fail($sformatf("model rejects a=%0d e=%0d", item.a, item.e));
    end
    expected.hit = (verdict == 1);
    expected.rnti_index = rnti_index;
    expected.rnti = (verdict == 1) ? item.rnti[rnti_index] : '0;
    expected.a = item.a;
    expected.abs_metric = abs_metric;
    expected.payload = payload;
    expected.list_steps = list_steps;
    expected.nodes = nodes;
    return expected;
  endfunction

  function automatic gal_hit_t hit_load(addr_t addr);
    gal_hit_t record;
    for (int i = 0; i < HitBytes; i++) begin
      record[8*i+:8] = mem_read8(addr + addr_t'(i));
    end
    return record;
  endfunction

  function automatic bit region_untouched(addr_t addr, int unsigned bytes);
    for (int unsigned i = 0; i < bytes; i++) begin
      if (mem_read8(addr + addr_t'(i)) != Poison) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic check_decode(job_t job, gal_cpl_t record);
    dec_expect_t expected = dec_expect[job.case_index];
    gal_hit_t hit = hit_load(job.data_lo);
    string who = $sformatf("decode ring %0d slot %0d a=%0d", job.ring, job.slot, expected.a);
    job_cycles_seen[job.case_index] = record.cycles;
    if (record.hit_count == 0) begin
      expect_true({who, ": no hit counted, so the result record stays unwritten"},
                  region_untouched(job.data_lo, HitBytes));
      return;
    end
    expect_equal({who, " hit count"}, record.hit_count, 1);
    expect_true({who, ": a hit that the model does not find"}, expected.hit);
    if (!expected.hit) begin
      return;
    end

    // the memory model drops data that it answers with an error
    foreach (write_log[i]) begin
      if (write_log[i].lo <= job.data_lo + 31 && write_log[i].hi >= job.data_lo &&
          write_log[i].resp != AXI_RESP_OKAY) begin
        note({who, ": result write answered with an error, record not compared"});
        return;
      end
    end
    expect_equal({who, " abs_metric"}, hit.abs_metric, 32'(expected.abs_metric));
    expect_equal({who, " rnti"}, hit.rnti, expected.rnti);
    expect_equal({who, " rnti_index"}, hit.rnti_index, expected.rnti_index);
    expect_equal({who, " a_len"}, hit.a_len, expected.a);
    expect_equal({who, " cand_index, start_cce and agg_level"},
                 {hit.cand_index, hit.start_cce, hit.agg_level}, 0);
    expect_equal({who, " payload"}, hit.payload, expected.payload);
  endtask

  // encoder
  task automatic submit_encode(input int ring, input enc_case_t item, input int unsigned status,
                               output job_t job);
    submit_encode_at(ring, item, 1'b0, job);
    job_table[job_key(job.ring, job.slot)].status = status;
  endtask

  task automatic check_encode(job_t job, gal_cpl_t record);
    enc_expect_t expected = enc_expect[job.case_index];
    int mismatches = 0;
    int first = -1;
    int pad_ones = 0;
    int out_bytes = (expected.e + 7) / 8;
    int unit_bytes = (expected.e + 127) / 128 * 16;
    if (record.status != STATUS_OK) begin
      return;
    end
    for (int i = 0; i < 8 * out_bytes; i++) begin
      byte unsigned value = mem_read8(job.data_lo + addr_t'(i / 8));
      if (i >= expected.e) begin
        if (value[i%8] !== 1'b0) pad_ones++;
      end else if (value[i%8] !== expected.code[i]) begin
        mismatches++;
        if (first < 0) first = i;
      end
    end
    expect_true($sformatf("encode ring %0d slot %0d e=%0d: %0d output bits differ, first at %0d",
                          job.ring, job.slot, expected.e, mismatches, first), mismatches == 0);
    expect_true($sformatf("encode ring %0d slot %0d e=%0d: %0d bits past E_UCI in the last byte are not 0",
                          job.ring, job.slot, expected.e, pad_ones), pad_ones == 0);
    expect_true($sformatf("encode ring %0d slot %0d e=%0d: nothing written past byte ceil(E_UCI / 8) - 1",
                          job.ring, job.slot, expected.e),
                region_untouched(job.data_lo + addr_t'(out_bytes), unit_bytes - out_bytes + 16));
  endtask

  task automatic job_check_data(job_t job, gal_cpl_t record);
    case (job.kind)
      JobDecode: check_decode(job, record);
      JobEncode: check_encode(job, record);
      JobSearch: check_search(job, record);
      default: ;
    endcase
  endtask
