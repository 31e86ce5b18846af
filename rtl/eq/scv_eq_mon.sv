// Monitor stream of equalized cells, dropping at the FIFO input when full
module scv_eq_mon
  import scv_pkg::*;
#(
    parameter type eqcell_t = scv_eqcell_t
) (
    input  logic                          clk,
    // The reset also disables the concurrent assertions, which Verilator sees
    // as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          cell_valid,
    // Only the fields of the monitor beat are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  eqcell_t                       cell_in,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          m_axis_mon_tvalid,
    input  logic                          m_axis_mon_tready,
    output logic    [     AXIS_MON_W-1:0] m_axis_mon_tdata,
    output logic    [AXIS_MON_USER_W-1:0] m_axis_mon_tuser,
    output logic                          m_axis_mon_tlast,
    output logic                          mon_drop
);

  localparam int unsigned MON_COUNT_W = $clog2(MON_FIFO_DEPTH + 1);

  typedef struct packed {
    logic [AXIS_MON_W-1:0]      data;
    logic [AXIS_MON_USER_W-1:0] user;
    logic                       last;
  } mon_beat_t;

  mon_beat_t                   mon_beat;
  mon_beat_t                   mon_head;
  logic                        mon_push;
  logic                        mon_empty;
  logic                        mon_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [MON_COUNT_W-1:0] mon_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        gap_pending;

  // Beat fields
  always_comb begin
    mon_beat             = '0;
    mon_beat.data[11:0]  = cell_in.x.re;
    mon_beat.data[23:12] = cell_in.x.im;
    mon_beat.data[31:24] = cell_in.csi;
    mon_beat.user[15:0]  = cell_in.hdr.tag.count;
    mon_beat.user[28:16] = 13'(cell_in.hdr.carrier);
    mon_beat.user[29]    = gap_pending;
    mon_beat.user[31:30] = cell_in.hdr.kind[1:0];
    mon_beat.last        = cell_in.hdr.last;
  end

  assign mon_push = cell_valid && !mon_full;

  // Drop pulse and the gap flag of the next beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_pending <= 1'b0;
      mon_drop    <= 1'b0;
    end else begin
      mon_drop <= cell_valid && mon_full;
      if (cell_valid) begin
        gap_pending <= mon_full;
      end
    end
  end

  scv_fifo #(
      .data_t(mon_beat_t),
      .DEPTH (MON_FIFO_DEPTH)
  ) u_mon_fifo (
      .clk      (clk),
      .clear    (1'b0),
      .rst_n    (rst_n),
      .push     (mon_push),
      .push_data(mon_beat),
      .pop      (m_axis_mon_tvalid && m_axis_mon_tready),
      .head     (mon_head),
      .empty    (mon_empty),
      .full     (mon_full),
      .count    (mon_count)
  );

  assign m_axis_mon_tvalid = !mon_empty;
  assign m_axis_mon_tdata  = mon_head.data;
  assign m_axis_mon_tuser  = mon_head.user;
  assign m_axis_mon_tlast  = mon_head.last;

`ifndef SYNTHESIS
  // Assertions
  a_mon_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_mon_tvalid && !m_axis_mon_tready |=> m_axis_mon_tvalid
      && $stable(
      m_axis_mon_tdata
  ) && $stable(
      m_axis_mon_tuser
  ) && $stable(
      m_axis_mon_tlast
  ));

  a_mon_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid && !mon_push |-> mon_full);
`endif

endmodule
