module gal_crc_col
  import gal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode start
    input logic                                              decode_start,
    input logic [   EnginePairW-1:0]                         decode_buffer,
    input logic [         DciAW-1:0]                         decode_a,
    input logic [         DciKW-1:0]                         decode_k,
    input logic [PairsPerEngine-1:0][CrcKMax-1:0][DciKW-1:0] crc_pi,

    // parity state of the 24 leading ones
    output logic [DciCrcW-1:0] col_seed,

    // columns of the head chunk and the one after it
    input  logic                                  col_head_pop,
    output logic [1:0]                            col_chunk_valid,
    output logic [1:0][CrcLanes-1:0]              col_chunk_crc,
    output logic [1:0][CrcLanes-1:0][DciCrcW-1:0] col_chunk_vec
);

  localparam int unsigned FillW = $clog2(CrcChunkBufDepth + 1);
  localparam int unsigned ExpW = DciKW;
  localparam int unsigned SeedRomDepth = CrcAMax + 1;

  typedef logic [CrcColRomDepth-1:0][DciCrcW-1:0] col_rom_t;
  typedef logic [SeedRomDepth-1:0][DciCrcW-1:0] seed_rom_t;

  function automatic logic [DciCrcW-1:0] times_x(input logic [DciCrcW-1:0] rem);
    return rem[DciCrcW-1] ? ({rem[DciCrcW-2:0], 1'b0} ^ CrcPoly) : {rem[DciCrcW-2:0], 1'b0};
  endfunction

  // x^m mod g
  function automatic col_rom_t col_rom_build();
    col_rom_t rom;
    logic [DciCrcW-1:0] rem;
    rem = DciCrcW'(1);
    for (int m = 0; m < CrcColRomDepth; m++) begin
      rom[m] = rem;
      rem = times_x(rem);
    end
    return rom;
  endfunction

  // sum of x^(a+24+j) mod g over j = 0..23, which is x^a times the entry for a = 0
  function automatic seed_rom_t seed_rom_build();
    seed_rom_t rom;
    logic [DciCrcW-1:0] rem;
    logic [DciCrcW-1:0] sum;
    rem = DciCrcW'(1);
    sum = '0;
    for (int m = 0; m < 2 * DciCrcW; m++) begin
      if (m >= DciCrcW) begin
        sum = sum ^ rem;
      end
      rem = times_x(rem);
    end
    for (int a = 0; a < SeedRomDepth; a++) begin
      rom[a] = sum;
      sum = times_x(sum);
    end
    return rom;
  endfunction

  localparam col_rom_t ColRom = col_rom_build();
  localparam seed_rom_t SeedRom = seed_rom_build();

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_seed <= '0;
    end else begin
      col_seed <= (decode_a < DciAW'(SeedRomDepth)) ? SeedRom[decode_a] : '0;
    end
  end

  // issue chunks in information-bit order

  logic [CrcChunkW-1:0] issue_chunk_q;
  logic [CrcChunkW-1:0] chunk_total;
  logic issue_chunk;
  logic [FillW-1:0] fill_q;
  logic [FillW-1:0] fill_next;
  logic lookup_valid_q;
  logic [CrcLanes-1:0][ExpW-1:0] lookup_exp_q;
  logic [CrcLanes-1:0][ExpW-1:0] lookup_exp;
  logic [CrcChunks*CrcLanes-1:0][DciKW-1:0] pi_table;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_total <= '0;
    end else begin
      chunk_total <= CrcChunkW'((decode_k + DciKW'(CrcLanes - 1)) >> $clog2(CrcLanes));
    end
  end

  // a chunk is issued only when the buffer has room for it and for the one in lookup
  assign issue_chunk = !decode_start && (issue_chunk_q != chunk_total) &&
      ((fill_q + FillW'(lookup_valid_q)) < FillW'(CrcChunkBufDepth));

  always_comb begin
    pi_table = '0;
    pi_table[CrcKMax-1:0] = crc_pi[decode_buffer];
    for (int j = 0; j < CrcLanes; j++) begin
      lookup_exp[j] = ExpW'(decode_a) + ExpW'(DciCrcW - 1) - pi_table[CrcLanes*issue_chunk_q+j];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_chunk_q  <= '0;
      lookup_valid_q <= 1'b0;
    end else begin
      if (decode_start) begin
        issue_chunk_q <= '0;
      end else if (issue_chunk) begin
        issue_chunk_q <= issue_chunk_q + CrcChunkW'(1);
      end
      lookup_valid_q <= issue_chunk;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_chunk) begin
      lookup_exp_q <= lookup_exp;
    end
  end

  // lookup; an exponent below 24 is a crc bit, and its column is the one-hot check position

  logic [CrcLanes-1:0][DciCrcW-1:0] lookup_vec;
  logic [CrcLanes-1:0] lookup_crc;

  always_comb begin
    for (int j = 0; j < CrcLanes; j++) begin
      lookup_vec[j] = (lookup_exp_q[j] < ExpW'(CrcColRomDepth)) ? ColRom[lookup_exp_q[j]] : '0;
      lookup_crc[j] = lookup_exp_q[j] < ExpW'(DciCrcW);
    end
  end

  // chunk buffer, shifted on every head pop

  logic lookup_push;
  logic [CrcChunkBufDepth-1:0][CrcLanes-1:0] chunk_crc_q;
  logic [CrcChunkBufDepth-1:0][CrcLanes-1:0][DciCrcW-1:0] chunk_vec_q;

  assign lookup_push = lookup_valid_q && !decode_start;
  assign fill_next   = fill_q - FillW'(col_head_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (decode_start) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_next + FillW'(lookup_push);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < CrcChunkBufDepth; e++) begin
      if (lookup_push && (FillW'(e) == fill_next)) begin
        chunk_vec_q[e] <= lookup_vec;
        chunk_crc_q[e] <= lookup_crc;
      end else if (col_head_pop && (e + 1 < CrcChunkBufDepth)) begin
        chunk_vec_q[e] <= chunk_vec_q[(e+1)%CrcChunkBufDepth];
        chunk_crc_q[e] <= chunk_crc_q[(e+1)%CrcChunkBufDepth];
      end
    end
  end

  assign col_chunk_valid[0] = fill_q > FillW'(0);
  assign col_chunk_valid[1] = fill_q > FillW'(1);
  assign col_chunk_crc = chunk_crc_q[1:0];
  assign col_chunk_vec = chunk_vec_q[1:0];

endmodule
