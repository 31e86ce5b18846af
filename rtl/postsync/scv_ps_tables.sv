// Carrier map and continual-pilot list RAMs with the firmware table port.
// The datapath reads each RAM at most every other cycle and always wins, so
// a table access waits one cycle at most.
module scv_ps_tables
  import scv_pkg::*;
  import scv_ps_pkg::*;
#(
    parameter type tbl_req_t = scv_tbl_req_t,
    parameter type tbl_rsp_t = scv_tbl_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic              map_dp_en,
    input  logic [MAP_AW-1:0] map_dp_addr,
    output logic [ MAP_W-1:0] map_rdata,
    input  logic              cpl_dp_en,
    input  logic [CPL_AW-1:0] cpl_dp_addr,
    output logic [ CPL_W-1:0] cpl_rdata,

    input  logic     tbl_req_valid,
    output logic     tbl_req_ready,
    input  tbl_req_t tbl_req,
    output logic     tbl_rsp_valid,
    output tbl_rsp_t tbl_rsp
);

  logic              tbl_fire;
  logic              tbl_map;
  logic              tbl_cpl;
  logic              tbl_in_range;
  logic [MAP_AW-1:0] tbl_map_addr;
  logic [CPL_AW-1:0] tbl_cpl_addr;
  logic [ CPL_W-1:0] cpl_wdata;
  logic [       1:0] tbl_read_pipe;
  logic [       1:0] tbl_read_map;

  always_comb begin
    tbl_map = (tbl_req.sel == TBL_CMAP);
    tbl_cpl = (tbl_req.sel == TBL_CPLIST);
    tbl_map_addr = (tbl_req.region == MODE_8K) ? MAP_AW'(N_2K) + MAP_AW'(tbl_req.addr)
                                               : MAP_AW'(tbl_req.addr);
    tbl_cpl_addr = (tbl_req.region == MODE_8K) ? CPL_AW'(CP_LIST_2K) + CPL_AW'(tbl_req.addr)
                                               : CPL_AW'(tbl_req.addr);
    if (tbl_map) begin
      tbl_in_range = (32'(tbl_req.addr) < ((tbl_req.region == MODE_8K) ? N_8K : N_2K));
    end else begin
      tbl_in_range = (32'(tbl_req.addr) < ((tbl_req.region == MODE_8K) ? CP_LIST_8K : CP_LIST_2K));
    end
    tbl_req_ready = tbl_map ? !map_dp_en : (tbl_cpl ? !cpl_dp_en : 1'b1);
    tbl_fire      = tbl_req_valid && tbl_req_ready && tbl_in_range && (tbl_map || tbl_cpl);
    cpl_wdata     = {tbl_req.wdata[15], tbl_req.wdata[CARRIER_W-1:0]};
  end

  scv_ram_sp #(
      .DEPTH(MAP_DEPTH),
      .WIDTH(MAP_W)
  ) u_map (
      .clk  (clk),
      .en   (map_dp_en || (tbl_fire && tbl_map)),
      .we   (!map_dp_en && tbl_req.write),
      .addr (map_dp_en ? map_dp_addr : tbl_map_addr),
      .wdata(tbl_req.wdata[MAP_W-1:0]),
      .rdata(map_rdata)
  );

  scv_ram_sp #(
      .DEPTH(CPL_DEPTH),
      .WIDTH(CPL_W)
  ) u_cp_list (
      .clk  (clk),
      .en   (cpl_dp_en || (tbl_fire && tbl_cpl)),
      .we   (!cpl_dp_en && tbl_req.write),
      .addr (cpl_dp_en ? cpl_dp_addr : tbl_cpl_addr),
      .wdata(cpl_wdata),
      .rdata(cpl_rdata)
  );

  // Table reads answer two cycles after acceptance, other tables read as 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_read_pipe <= '0;
      tbl_read_map  <= '0;
    end else begin
      tbl_read_pipe <= {tbl_read_pipe[0], tbl_req_valid && tbl_req_ready && !tbl_req.write};
      tbl_read_map  <= {tbl_read_map[0], tbl_fire ? (tbl_map ? 1'b1 : 1'b0) : 1'b0};
    end
  end

  logic [1:0] tbl_read_cpl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_read_cpl <= '0;
    end else begin
      tbl_read_cpl <= {tbl_read_cpl[0], tbl_fire && tbl_cpl};
    end
  end

  always_comb begin
    tbl_rsp_valid = tbl_read_pipe[1];
    tbl_rsp       = '0;
    if (tbl_read_map[1]) begin
      tbl_rsp.rdata = TBL_DATA_W'(map_rdata);
    end else if (tbl_read_cpl[1]) begin
      tbl_rsp.rdata = {
        cpl_rdata[CPL_W-1], (TBL_DATA_W - 1 - CARRIER_W)'(0), cpl_rdata[CARRIER_W-1:0]
      };
    end
  end


`ifndef SYNTHESIS
  a_table_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tbl_req_valid && !tbl_req_ready) |=> tbl_req_ready);

  a_map_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) map_dp_en |=> !map_dp_en);

  a_list_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_dp_en |=> !cpl_dp_en);
`endif

endmodule
