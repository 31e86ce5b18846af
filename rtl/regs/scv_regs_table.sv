// Table access towards postsync and deint, with write protection
//
// We check a table write against the protection rules in the first cycle of
// its access phase, then hold the request to the owning unit until it is
// taken and, for a read, wait for the owner's fixed-latency answer. A refused
// write never reaches the owner.
module scv_regs_table
  import scv_pkg::*;
#(
    parameter type tbl_req_t = scv_tbl_req_t,
    parameter type tbl_rsp_t = scv_tbl_rsp_t
) (
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Access from the APB side
    input  logic                          start,
    input  logic                          write,
    input  scv_tbl_sel_e                  sel,
    input  scv_mode_e                     region,
    input  logic         [TBL_ADDR_W-1:0] entry,
    input  logic         [TBL_DATA_W-1:0] wdata,
    input  logic                          strobes_full,
    output logic                          idle,
    output logic                          done,
    output logic                          error,
    output logic         [TBL_DATA_W-1:0] rdata,

    // Protection inputs
    input logic            enabled,
    input logic            blind,
    input scv_mode_e       mode,
    input logic      [1:0] busy_modes,

    // Owners
    output logic     ps_tbl_req_valid,
    input  logic     ps_tbl_req_ready,
    output tbl_req_t ps_tbl_req,
    input  logic     ps_tbl_rsp_valid,
    input  tbl_rsp_t ps_tbl_rsp,
    output logic     di_tbl_req_valid,
    input  logic     di_tbl_req_ready,
    output tbl_req_t di_tbl_req,
    input  logic     di_tbl_rsp_valid,
    input  tbl_rsp_t di_tbl_rsp
);

  localparam int unsigned RSP_MAX = 4;
  localparam int unsigned WAIT_W = 5;

  typedef enum logic [1:0] {
    TBL_IDLE,
    TBL_REQ,
    TBL_RSP,
    TBL_DONE
  } tbl_state_e;

  tbl_state_e state_q;
  logic       error_q;
  tbl_req_t   req_q;
  logic       to_deint_q;
  logic       req_ready;
  logic       rsp_valid;
  logic       protected_write;

  assign req_ready = to_deint_q ? di_tbl_req_ready : ps_tbl_req_ready;
  assign rsp_valid = to_deint_q ? di_tbl_rsp_valid : ps_tbl_rsp_valid;

  // Protection
  // A region is refused while a symbol of its mode is in flight, whether or
  // not the receiver is enabled, and the bit permutations serve every symbol.
  always_comb begin
    if (sel == TBL_BITPERM) begin
      protected_write = enabled || (busy_modes != 2'b00);
    end else begin
      protected_write = busy_modes[region] || (enabled && (blind || (mode == region)));
    end
  end

  // Request and answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= TBL_IDLE;
      error_q    <= 1'b0;
      req_q      <= '0;
      to_deint_q <= 1'b0;
    end else begin
      case (state_q)
        TBL_IDLE: begin
          if (start) begin
            req_q.write  <= write;
            req_q.sel    <= sel;
            req_q.region <= region;
            req_q.addr   <= entry;
            req_q.wdata  <= wdata;
            to_deint_q   <= (sel == TBL_SYMPERM) || (sel == TBL_BITPERM);
            if (write && (!strobes_full || protected_write)) begin
              error_q <= 1'b1;
              state_q <= TBL_DONE;
            end else begin
              error_q <= 1'b0;
              state_q <= TBL_REQ;
            end
          end
        end
        TBL_REQ: begin
          if (req_ready) begin
            state_q <= req_q.write ? TBL_DONE : TBL_RSP;
          end
        end
        TBL_RSP: begin
          if (rsp_valid) begin
            state_q <= TBL_DONE;
          end
        end
        TBL_DONE: state_q <= TBL_IDLE;
        default:  state_q <= TBL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata <= '0;
    end else if (start) begin
      rdata <= '0;
    end else if ((state_q == TBL_RSP) && rsp_valid) begin
      rdata <= to_deint_q ? di_tbl_rsp.rdata : ps_tbl_rsp.rdata;
    end
  end

  assign idle = (state_q == TBL_IDLE);
  assign done = (state_q == TBL_DONE);
  assign error = error_q;

  assign ps_tbl_req_valid = (state_q == TBL_REQ) && !to_deint_q;
  assign di_tbl_req_valid = (state_q == TBL_REQ) && to_deint_q;
  assign ps_tbl_req = req_q;
  assign di_tbl_req = req_q;

`ifndef SYNTHESIS
  // Assertion helpers
  logic [WAIT_W-1:0] owner_wait_q;
  logic [WAIT_W-1:0] rsp_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_wait_q <= '0;
      rsp_wait_q   <= '0;
    end else begin
      owner_wait_q <= (state_q == TBL_REQ && !req_ready) ? owner_wait_q + 1'b1 : '0;
      rsp_wait_q   <= (state_q == TBL_RSP && !rsp_valid) ? rsp_wait_q + 1'b1 : '0;
    end
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle);

  a_ps_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ps_tbl_req_valid && !ps_tbl_req_ready |=> ps_tbl_req_valid && $stable(
      ps_tbl_req
  ));

  a_di_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    di_tbl_req_valid && !di_tbl_req_ready |=> di_tbl_req_valid && $stable(
      di_tbl_req
  ));

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(ps_tbl_req_valid && di_tbl_req_valid));

  a_owner_accepts :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(owner_wait_q) <= TBL_WAIT_MAX);

  a_owner_answers :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rsp_wait_q) < RSP_MAX);

  a_refused_write_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
    start && write && protected_write |=> !ps_tbl_req_valid && !di_tbl_req_valid);
`endif

endmodule
