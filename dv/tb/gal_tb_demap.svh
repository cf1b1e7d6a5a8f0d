  // control region demapper, bpsk over awgn
  localparam real DemapLsbPerSigma = 6.0;
  localparam int DemapLlrMax = 31;
  localparam int CceIgnoredBytes = CceBytes - CceLlrs;

  typedef struct {
    addr_t base;
    int cce_count;
  } region_t;

  // the rule of the model's error-rate runs, so a planted snr keeps its measured error rate
  function automatic byte demap_llr(real r_over_sigma);
    real scaled = r_over_sigma * DemapLsbPerSigma;
    int q = int'($floor(scaled + 0.5));
    if (q > DemapLlrMax) q = DemapLlrMax;
    if (q < -DemapLlrMax) q = -DemapLlrMax;
    return byte'(q);
  endfunction

  // es/n0 of the coded bits in db to the noise sigma of a unit bpsk symbol
  function automatic real demap_sigma(real es_n0_db);
    return $sqrt(1.0 / (2.0 * (10.0 ** (es_n0_db / 10.0))));
  endfunction

  function automatic addr_t region_llr_addr(region_t region, int start, int index);
    return region.base + addr_t'((start + index / CceLlrs) * CceBytes + index % CceLlrs);
  endfunction

  // bits 7:6 and the padding bytes of a block carry junk because the block must ignore them
  function automatic void region_put(addr_t addr, byte llr);
    mem_write8(addr, (byte'(llr) & 8'h3F) | byte'(($urandom % 4) << 6));
  endfunction

  function automatic region_t region_noise(int cce_count);
    region_t region;
    region.cce_count = cce_count;
    region.base = alloc(cce_count * CceBytes, CceBytes);
    for (int block = 0; block < cce_count; block++) begin
      addr_t block_base = region.base + addr_t'(block * CceBytes);
      for (int i = 0; i < CceLlrs; i++) begin
        region_put(block_base + addr_t'(i), demap_llr(gauss()));
      end
      for (int i = 0; i < CceIgnoredBytes; i++) begin
        mem_write8(block_base + addr_t'(CceLlrs + i), byte'($urandom));
      end
    end
    return region;
  endfunction

  // one dci codeword over the blocks of a candidate
  function automatic void region_plant(region_t region, int start, int agg_level,
                                       logic [EMax-1:0] code, real es_n0_db);
    real sigma = demap_sigma(es_n0_db);
    for (int i = 0; i < CceLlrs * agg_level; i++) begin
      real symbol = code[i] ? -1.0 : 1.0;
      region_put(region_llr_addr(region, start, i), demap_llr((symbol + sigma * gauss()) / sigma));
    end
  endfunction

  // llrs of a candidate as the decoder gathers them
  function automatic void region_llrs(region_t region, int start, int agg_level,
                                      output byte llr[EMax]);
    for (int i = 0; i < EMax; i++) begin
      llr[i] = 0;
    end
    for (int i = 0; i < CceLlrs * agg_level; i++) begin
      byte unsigned raw = mem_read8(region_llr_addr(region, start, i));
      llr[i] = byte'({{2{raw[5]}}, raw[5:0]});
    end
  endfunction
