// Two-slot output buffer and the HP and LP ports
//
// A slot is reserved for a symbol when its first cell arrives, filled by the
// read side once the symbol is complete, and then read by both ports in slot
// order. It is freed when every port with bits in the symbol has sent its
// last beat. Admission always looks at the older slot, so symbols leave in
// the order they arrived.
module scv_deint_outbuf
  import scv_pkg::*;
#(
    parameter int unsigned CELL_ADDR_W = 13,
    localparam int unsigned WORD_W = BITS_PER_CELL * SOFT_W
) (
    input  logic                              clk,
    // The reset also disables the concurrent assertions, which Verilator sees
    // as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic                              alloc_slot,
    output logic                              alloc_free,
    input  logic                              reserve,
    input  logic       [       CARRIER_W-1:0] reserve_cells,
    input  scv_const_e                        reserve_constel,
    input  logic                              reserve_hier,
    input  scv_mode_e                         reserve_mode,
    input  logic       [       SYM_CNT_W-1:0] reserve_count,
    input  logic                              reserve_drop,
    input  logic                              commit,
    input  logic                              cancel,
    input  logic                              filled,
    input  logic                              filled_slot,
    input  logic                              wr_en,
    input  logic                              wr_slot,
    input  logic       [     CELL_ADDR_W-1:0] wr_addr,
    input  logic       [          WORD_W-1:0] wr_data,
    output logic                              m_axis_hp_tvalid,
    input  logic                              m_axis_hp_tready,
    output logic       [     AXIS_SOFT_W-1:0] m_axis_hp_tdata,
    output logic       [AXIS_SOFT_USER_W-1:0] m_axis_hp_tuser,
    output logic                              m_axis_hp_tlast,
    output logic                              m_axis_lp_tvalid,
    input  logic                              m_axis_lp_tready,
    output logic       [     AXIS_SOFT_W-1:0] m_axis_lp_tdata,
    output logic       [AXIS_SOFT_USER_W-1:0] m_axis_lp_tuser,
    output logic                              m_axis_lp_tlast,
    output logic                              delivered,
    output logic       [                 1:0] busy_modes
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned PORTS = 2;
  localparam int unsigned HP = 0;
  localparam int unsigned LP = 1;
  localparam int unsigned MAX_CELLS = (SYM_PERM_8K > SYM_PERM_2K) ? SYM_PERM_8K : SYM_PERM_2K;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_RESERVED,
    SLOT_READY
  } slot_state_e;

  typedef struct packed {
    logic [CARRIER_W-1:0] cells;
    scv_const_e           constel;
    logic                 hier;
    scv_mode_e            mode;
    logic [SYM_CNT_W-1:0] count;
    logic                 drop;
  } slot_info_t;

  slot_state_e [SLOTS-1:0]                  state;
  slot_info_t                               info          [SLOTS];
  logic        [SLOTS-1:0][      PORTS-1:0] port_done;
  logic        [SLOTS-1:0]                  release_slot;

  // Port side signals
  logic        [PORTS-1:0]                  port_slot;
  logic        [PORTS-1:0]                  port_ready;
  logic        [PORTS-1:0]                  port_finished;
  logic        [PORTS-1:0]                  mem_req;
  logic        [PORTS-1:0][CELL_ADDR_W-1:0] mem_addr;
  logic        [PORTS-1:0]                  mem_grant;
  logic        [SLOTS-1:0][     WORD_W-1:0] slot_rdata;

  for (genvar p = 0; p < PORTS; p++) begin : g_ready
    assign port_ready[p] = (state[port_slot[p]] == SLOT_READY) && !port_done[port_slot[p]][p];
  end

  // Slot states
  always_comb begin
    for (int s = 0; s < int'(SLOTS); s++) begin
      release_slot[s] = (state[s] == SLOT_READY) && (&port_done[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= {SLOTS{SLOT_FREE}};
      port_done  <= '0;
      alloc_slot <= 1'b0;
      delivered  <= 1'b0;
    end else begin
      delivered <= |release_slot;
      for (int s = 0; s < int'(SLOTS); s++) begin
        if (release_slot[s]) begin
          state[s] <= SLOT_FREE;
        end
        // A port has already moved to its next slot when its done pulse arrives
        for (int p = 0; p < int'(PORTS); p++) begin
          if (port_finished[p] && port_slot[p] != 1'(s)) begin
            port_done[s][p] <= 1'b1;
          end
        end
      end
      if (cancel) begin
        state[alloc_slot] <= SLOT_FREE;
      end
      if (reserve) begin
        state[alloc_slot]     <= SLOT_RESERVED;
        port_done[alloc_slot] <= '0;
      end
      if (commit) begin
        alloc_slot <= !alloc_slot;
      end
      if (filled) begin
        state[filled_slot] <= SLOT_READY;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reserve) begin
      info[alloc_slot].cells   <= reserve_cells;
      info[alloc_slot].constel <= reserve_constel;
      info[alloc_slot].hier    <= reserve_hier;
      info[alloc_slot].mode    <= reserve_mode;
      info[alloc_slot].count   <= reserve_count;
      info[alloc_slot].drop    <= reserve_drop;
    end
  end

  assign alloc_free = (state[alloc_slot] == SLOT_FREE);

  // Slot memories, read by both ports in turns
  logic                              turn;
  logic [SLOTS-1:0]                  ram_en;
  logic [SLOTS-1:0]                  ram_we;
  logic [SLOTS-1:0][CELL_ADDR_W-1:0] ram_addr;

  always_comb begin
    mem_grant = '0;
    if (mem_req[HP] && mem_req[LP] && port_slot[HP] == port_slot[LP]) begin
      mem_grant[turn] = 1'b1;
    end else begin
      mem_grant = mem_req;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn <= 1'b0;
    end else if (mem_req[HP] && mem_req[LP] && port_slot[HP] == port_slot[LP]) begin
      turn <= !turn;
    end
  end

  always_comb begin
    for (int s = 0; s < int'(SLOTS); s++) begin
      ram_en[s]   = 1'b0;
      ram_we[s]   = 1'b0;
      ram_addr[s] = wr_addr;
      if (wr_en && wr_slot == 1'(s)) begin
        ram_en[s] = 1'b1;
        ram_we[s] = 1'b1;
      end else begin
        for (int p = 0; p < int'(PORTS); p++) begin
          if (mem_grant[p] && port_slot[p] == 1'(s)) begin
            ram_en[s]   = 1'b1;
            ram_addr[s] = mem_addr[p];
          end
        end
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    scv_ram_sp #(
        .DEPTH(MAX_CELLS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[s]),
        .we   (ram_we[s]),
        .addr (ram_addr[s][$clog2(MAX_CELLS)-1:0]),
        .wdata(wr_data),
        .rdata(slot_rdata[s])
    );
  end

  // Ports
  scv_deint_port #(
      .LOW_PRIORITY(1'b0),
      .CELL_ADDR_W (CELL_ADDR_W)
  ) u_hp (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot        (port_slot[HP]),
      .slot_ready  (port_ready[HP]),
      .slot_cells  (info[port_slot[HP]].cells),
      .slot_constel(info[port_slot[HP]].constel),
      .slot_hier   (info[port_slot[HP]].hier),
      .slot_count  (info[port_slot[HP]].count),
      .slot_drop   (info[port_slot[HP]].drop),
      .slot_done   (port_finished[HP]),
      .mem_req     (mem_req[HP]),
      .mem_addr    (mem_addr[HP]),
      .mem_grant   (mem_grant[HP]),
      .mem_rdata   (slot_rdata[port_slot[HP]]),
      .tvalid      (m_axis_hp_tvalid),
      .tready      (m_axis_hp_tready),
      .tdata       (m_axis_hp_tdata),
      .tuser       (m_axis_hp_tuser),
      .tlast       (m_axis_hp_tlast)
  );

  scv_deint_port #(
      .LOW_PRIORITY(1'b1),
      .CELL_ADDR_W (CELL_ADDR_W)
  ) u_lp (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot        (port_slot[LP]),
      .slot_ready  (port_ready[LP]),
      .slot_cells  (info[port_slot[LP]].cells),
      .slot_constel(info[port_slot[LP]].constel),
      .slot_hier   (info[port_slot[LP]].hier),
      .slot_count  (info[port_slot[LP]].count),
      .slot_drop   (info[port_slot[LP]].drop),
      .slot_done   (port_finished[LP]),
      .mem_req     (mem_req[LP]),
      .mem_addr    (mem_addr[LP]),
      .mem_grant   (mem_grant[LP]),
      .mem_rdata   (slot_rdata[port_slot[LP]]),
      .tvalid      (m_axis_lp_tvalid),
      .tready      (m_axis_lp_tready),
      .tdata       (m_axis_lp_tdata),
      .tuser       (m_axis_lp_tuser),
      .tlast       (m_axis_lp_tlast)
  );

  // Symbols held, per mode
  always_comb begin
    busy_modes = '0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (state[s] != SLOT_FREE) begin
        busy_modes[info[s].mode] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    reserve |-> state[alloc_slot] == SLOT_FREE || cancel);

  a_fill_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    filled |-> state[filled_slot] == SLOT_RESERVED);

  a_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> state[wr_slot] == SLOT_RESERVED);

  a_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_grant[HP] |-> state[port_slot[HP]] == SLOT_READY);

  a_read_ready_lp :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_grant[LP] |-> state[port_slot[LP]] == SLOT_READY);

  a_hp_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_hp_tvalid |-> state[port_slot[HP]] == SLOT_READY);

  a_lp_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_lp_tvalid |-> state[port_slot[LP]] == SLOT_READY);
`endif

endmodule
