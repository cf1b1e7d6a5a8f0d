module gal_tree_psum
  import gal_pkg::*;
#(
    localparam int unsigned ChunkSelW = FgChunkSelW
) (
    input  logic                               clk,
    input  logic                               surv_valid,
    input  logic [  ListMax-1:0]               surv_slot_valid,
    input  logic [  ListMax-1:0][ListIdxW-1:0] surv_parent,
    input  logic                               exec_psum_merge_valid,
    input  logic [    LogNW-1:0]               exec_psum_merge_level,
    input  logic [    LogNW-1:0]               exec_psum_merge_top,
    input  logic [  ListMax-1:0][ NodeMax-1:0] node_tree_x,
    input  logic [    LogNW-1:0]               fg_psum_read_level,
    input  logic [ChunkSelW-1:0]               fg_psum_read_chunk,
    output logic [  ListMax-1:0][ FgWidth-1:0] psum_fg_left
);

  logic [LlrLevels-1:0][ListMax-1:0][FgWidth-1:0] left_by_level;

  // level l holds the codeword of the last finished left child at level l
  for (genvar level = 0; level < LlrLevels; level++) begin : g_level
    localparam int unsigned Width = 1 << level;
    localparam int unsigned Chunks = (Width > FgWidth) ? Width / FgWidth : 1;

    logic [ListMax-1:0][Width-1:0] psum_q;
    logic [ListMax-1:0][Width-1:0] merged;

    // codeword of the subtree that the finished node completes at this level
    if (level == 0) begin : g_first
      always_comb begin
        for (int slot = 0; slot < ListMax; slot++) begin
          merged[slot] = node_tree_x[slot][0];
        end
      end
    end else begin : g_upper
      always_comb begin
        for (int slot = 0; slot < ListMax; slot++) begin
          merged[slot] = '0;
          if (LogNW'(level) == exec_psum_merge_level) begin
            // a node above NodeMax is rate-0 and its codeword is zero
            merged[slot] = Width'(node_tree_x[slot]);
          end else if (LogNW'(level) > exec_psum_merge_level) begin
            merged[slot] = {
              g_level[level-1].merged[slot],
              g_level[level-1].psum_q[slot] ^ g_level[level-1].merged[slot]
            };
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (surv_valid) begin
        for (int slot = 0; slot < ListMax; slot++) begin
          if (surv_slot_valid[slot]) begin
            psum_q[slot] <= psum_q[surv_parent[slot]];
          end
        end
      end else if (exec_psum_merge_valid && exec_psum_merge_top == LogNW'(level)) begin
        psum_q <= merged;
      end
    end

    // left sibling bits for a g step, one f/g width at a time
    if (Chunks > 1) begin : g_chunked
      localparam int unsigned ChunkW = $clog2(Chunks);
      always_comb begin
        for (int slot = 0; slot < ListMax; slot++) begin
          left_by_level[level][slot] =
              psum_q[slot][FgWidth*fg_psum_read_chunk[ChunkW-1:0]+:FgWidth];
        end
      end
    end else begin : g_single
      always_comb begin
        for (int slot = 0; slot < ListMax; slot++) begin
          left_by_level[level][slot] = FgWidth'(psum_q[slot]);
        end
      end
    end
  end

  assign psum_fg_left = left_by_level[fg_psum_read_level];

endmodule
