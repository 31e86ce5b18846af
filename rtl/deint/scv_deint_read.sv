// Symbol deinterleaver read side and bit deinterleaver
//
// A complete half is read in blocks of 126 cells. Each cell is fetched in
// output order, through H(q) for an even symbol or directly for an odd one,
// into a block buffer. The block is then drained one output cell per cycle,
// each of its bits taken from the cell that the bit permutation names, and
// written into the symbol's reserved output slot.
module scv_deint_read
  import scv_pkg::*;
#(
    parameter int unsigned CELL_ADDR_W = 13,
    parameter int unsigned PERM_ADDR_W = 13,
    localparam int unsigned WORD_W = BITS_PER_CELL * SOFT_W,
    localparam int unsigned POS_W = BIT_PERM_W
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                start,
    input  logic                                start_half,
    input  logic                                start_slot,
    input  logic [    CARRIER_W-1:0]            start_cells,
    input  logic                                start_odd,
    input  logic [  PERM_ADDR_W-1:0]            start_base,
    output logic                                busy,
    output logic                                done,
    output logic                                done_half,
    output logic                                done_slot,
    input  logic                                perm_slot,
    output logic                                perm_req,
    output logic [  PERM_ADDR_W-1:0]            perm_addr,
    input  logic [  CELL_ADDR_W-1:0]            perm_rdata,
    output logic                                half_req,
    output logic                                half_sel,
    output logic [  CELL_ADDR_W-1:0]            half_addr,
    input  logic [       WORD_W-1:0]            half_rdata,
    output logic [        POS_W-1:0]            lookup_cell,
    input  logic [BITS_PER_CELL-1:0][POS_W-1:0] lookup_pos,
    output logic                                slot_we,
    output logic                                slot_sel,
    output logic [  CELL_ADDR_W-1:0]            slot_addr,
    output logic [       WORD_W-1:0]            slot_wdata
);

  localparam int unsigned BLOCK = BIT_PERM_LEN;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_FILL,
    READ_DRAIN
  } read_state_e;

  read_state_e                   state;
  logic                          half_q;
  logic                          slot_q;
  logic                          odd_q;
  logic        [  CARRIER_W-1:0] cells_q;
  logic        [PERM_ADDR_W-1:0] base_q;
  logic        [  CARRIER_W-1:0] block_base;
  logic        [      POS_W-1:0] block_len;
  logic        [      POS_W-1:0] issued;
  logic        [      POS_W-1:0] landed;
  logic        [      POS_W-1:0] drained;
  logic        [  CARRIER_W-1:0] remaining;
  logic                          issue;
  logic                          drain;
  logic                          block_end;

  assign remaining = cells_q - block_base;
  assign issue     = (state == READ_FILL) && perm_slot && (issued < block_len);
  assign drain     = (state == READ_DRAIN) && (drained < block_len);

  // Fetch through the permutation, then from the half
  logic                   fetch_1;
  logic                   fetch_2;
  logic [CELL_ADDR_W-1:0] fetch_q_1;
  logic [CELL_ADDR_W-1:0] fetch_q_2;
  logic [      POS_W-1:0] fetch_w_1;
  logic [      POS_W-1:0] fetch_w_2;
  logic                   land_1;
  logic                   land_2;
  logic [      POS_W-1:0] land_w_1;
  logic [      POS_W-1:0] land_w_2;

  assign perm_req  = issue;
  assign perm_addr = base_q + PERM_ADDR_W'(block_base) + PERM_ADDR_W'(issued);

  assign half_req  = fetch_2;
  assign half_sel  = half_q;
  assign half_addr = odd_q ? fetch_q_2 : perm_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_1 <= 1'b0;
      fetch_2 <= 1'b0;
      land_1  <= 1'b0;
      land_2  <= 1'b0;
    end else begin
      fetch_1 <= issue;
      fetch_2 <= fetch_1;
      land_1  <= fetch_2;
      land_2  <= land_1;
    end
  end

  always_ff @(posedge clk) begin
    fetch_q_1 <= CELL_ADDR_W'(block_base) + CELL_ADDR_W'(issued);
    fetch_w_1 <= issued;
    fetch_q_2 <= fetch_q_1;
    fetch_w_2 <= fetch_w_1;
    land_w_1  <= fetch_w_2;
    land_w_2  <= land_w_1;
  end

  // Block buffer
  logic [WORD_W-1:0] block_q[BLOCK];

  always_ff @(posedge clk) begin
    if (land_2) begin
      block_q[land_w_2] <= half_rdata;
    end
  end

  // Drain through the bit permutations
  logic              gather;
  logic [ POS_W-1:0] gather_u;
  logic [WORD_W-1:0] gathered;

  assign lookup_cell = drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather <= 1'b0;
    end else begin
      gather <= drain;
    end
  end

  always_ff @(posedge clk) begin
    gather_u <= drained;
  end

  always_comb begin
    for (int e = 0; e < int'(BITS_PER_CELL); e++) begin
      if (lookup_pos[e] < block_len) begin
        gathered[e*SOFT_W+:SOFT_W] = block_q[lookup_pos[e]][e*SOFT_W+:SOFT_W];
      end else begin
        gathered[e*SOFT_W+:SOFT_W] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_we <= 1'b0;
    end else begin
      slot_we <= gather;
    end
  end

  always_ff @(posedge clk) begin
    slot_sel   <= slot_q;
    slot_addr  <= CELL_ADDR_W'(block_base) + CELL_ADDR_W'(gather_u);
    slot_wdata <= gathered;
  end

  // Block sequencing
  assign block_end = gather && (gather_u == block_len - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= READ_IDLE;
      half_q     <= 1'b0;
      slot_q     <= 1'b0;
      odd_q      <= 1'b0;
      cells_q    <= '0;
      base_q     <= '0;
      block_base <= '0;
      block_len  <= '0;
      issued     <= '0;
      landed     <= '0;
      drained    <= '0;
      done       <= 1'b0;
      done_half  <= 1'b0;
      done_slot  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        READ_IDLE: begin
          if (start) begin
            state      <= READ_FILL;
            half_q     <= start_half;
            slot_q     <= start_slot;
            odd_q      <= start_odd;
            cells_q    <= start_cells;
            base_q     <= start_base;
            block_base <= '0;
            block_len  <= (32'(start_cells) < BLOCK) ? POS_W'(start_cells) : POS_W'(BLOCK);
            issued     <= '0;
            landed     <= '0;
          end
        end
        READ_FILL: begin
          if (issue) begin
            issued <= issued + 1'b1;
          end
          if (land_2) begin
            landed <= landed + 1'b1;
            if (landed == block_len - 1'b1) begin
              state   <= READ_DRAIN;
              drained <= '0;
            end
          end
        end
        READ_DRAIN: begin
          if (drain) begin
            drained <= drained + 1'b1;
          end
          // The slot write of the last cell trails by one cycle, after which
          // the block buffer may be refilled
          if (block_end) begin
            if (32'(remaining) <= BLOCK) begin
              state     <= READ_IDLE;
              done      <= 1'b1;
              done_half <= half_q;
              done_slot <= slot_q;
            end else begin
              state <= READ_FILL;
              block_base <= block_base + CARRIER_W'(BLOCK);
              block_len  <= (32'(remaining) - BLOCK < BLOCK) ? POS_W'(32'(remaining) - BLOCK)
                  : POS_W'(BLOCK);
              issued <= '0;
              landed <= '0;
            end
          end
        end
        default: state <= READ_IDLE;
      endcase
    end
  end

  assign busy = (state != READ_IDLE);

`ifndef SYNTHESIS
  // Assertions
  a_no_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == READ_IDLE);

  a_land_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n) land_2 |-> state == READ_FILL);

  a_issue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) issued <= block_len);
`endif

endmodule
