// Read side of the postsync passes. A walker steps through the
// continual-pilot list (once per search shift, or once for the pilot pass) or
// through the carrier map for the drain, turns the entries into candidates and
// issues one buffer read per candidate. Each read leaves its header in an
// in-flight FIFO that is popped by the response, since the FFT answers in order.
module scv_ps_reader
  import scv_pkg::*;
  import scv_ps_pkg::*;
#(
    parameter type buf_req_t = scv_buf_req_t,
    parameter int unsigned OUT_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                        walk_start,
    input pass_e                       walk_start_pass,
    input logic                        setup,
    input logic signed [INT_OFS_W-1:0] shift_last,
    input logic        [CARRIER_W-1:0] centre,
    input logic        [CARRIER_W-1:0] last_carrier,
    input logic        [CARRIER_W-1:0] bin_mask,
    input logic        [   LIST_W-1:0] list_size,
    input logic        [   CPL_AW-1:0] list_base,
    input logic        [   MAP_AW-1:0] map_base,
    // Bins wrap modulo N, so a small build drops the upper offset bits
    /* verilator lint_off UNUSEDSIGNAL */
    input logic signed [INT_OFS_W-1:0] applied_offset,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic              map_dp_en,
    output logic [MAP_AW-1:0] map_dp_addr,
    input  logic [ MAP_W-1:0] map_rdata,
    output logic              cpl_dp_en,
    output logic [CPL_AW-1:0] cpl_dp_addr,
    input  logic [ CPL_W-1:0] cpl_rdata,

    output logic     buf_req_valid,
    input  logic     buf_req_ready,
    output buf_req_t buf_req,
    input  logic     buf_rsp_valid,
    output hdr_t     rsp_hdr,

    input  logic [$clog2(OUT_DEPTH+1)-1:0] out_count,
    input  logic                           cell_push,
    output logic                           idle
);

  localparam int unsigned SUBBAND_LOG2 = 10;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned INFLIGHT_DEPTH = 16;

  typedef struct packed {
    pass_e                       pass;
    logic [CARRIER_W-1:0]        carrier;
    logic [LIST_W-1:0]           index;
    scv_map_entry_t              map;
    logic                        band_start;
    logic                        last;
    logic                        dummy;
    logic signed [INT_OFS_W-1:0] shift;
  } cand_t;

  logic                                                   walk_on;

  // ---------------------------------------------------------------------------
  // Walker: reads the CP list or the carrier map, one entry every other cycle
  // ---------------------------------------------------------------------------
  pass_e                                                  walk_pass;
  logic                                                   walk_gen;
  logic        [            CARRIER_W-1:0]                walk_index;
  logic signed [            INT_OFS_W-1:0]                walk_shift;
  logic                                                   walk_pace;
  logic                                                   walk_stop;
  logic                                                   walk_read;
  logic                                                   list_done;
  logic                                                   drain_walked;
  logic        [                      1:0]                read_pipe;
  logic        [                      1:0]                read_gen;
  logic        [                      1:0][CARRIER_W-1:0] read_index;
  logic        [                      1:0]                read_final;
  logic                                                   dummy_pending;
  logic        [            CARRIER_W-1:0]                prev_carrier;
  logic                                                   list_first;

  logic                                                   queue_push;
  cand_t                                                  queue_data;
  logic                                                   queue_pop;
  cand_t                                                  queue_head;
  logic                                                   queue_empty;
  logic                                                   queue_full;
  logic        [$clog2(QUEUE_DEPTH+1)-1:0]                queue_count;


  assign walk_read   = walk_on && !walk_stop && walk_pace && !dummy_pending
                     && (32'(queue_count) + 4 <= QUEUE_DEPTH);
  assign map_dp_en = walk_read && (walk_pass == PASS_DRAIN);
  assign cpl_dp_en = walk_read && (walk_pass != PASS_DRAIN);
  assign map_dp_addr = map_base + MAP_AW'(walk_index);
  assign cpl_dp_addr = list_base + CPL_AW'(walk_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_on    <= 1'b0;
      walk_pass  <= PASS_DRAIN;
      walk_gen   <= 1'b0;
      walk_index <= '0;
      walk_shift <= '0;
      walk_pace  <= 1'b1;
      walk_stop  <= 1'b0;
      read_pipe  <= '0;
      read_gen   <= '0;
      read_index <= '0;
      read_final <= '0;
    end else begin
      read_pipe <= {read_pipe[0], walk_read};
      read_gen <= {read_gen[0], walk_gen};
      read_index <= {read_index[0], walk_index};
      read_final[1] <= read_final[0];
      read_final[0] <= (walk_pass == PASS_DRAIN) ? (walk_index == last_carrier)
                                                 : (32'(walk_index) + 1 == 32'(list_size));
      walk_pace <= walk_read ? 1'b0 : 1'b1;

      if (walk_start) begin
        walk_on    <= 1'b1;
        walk_pass  <= walk_start_pass;
        walk_gen   <= !walk_gen;
        walk_index <= '0;
        walk_stop  <= 1'b0;
        walk_shift <= (walk_start_pass == PASS_SEARCH) ? -INT_OFS_W'(shift_last) : '0;
      end else if (list_done && walk_pass == PASS_SEARCH && walk_shift != shift_last) begin
        walk_gen   <= !walk_gen;
        walk_index <= '0;
        walk_stop  <= 1'b0;
        walk_shift <= walk_shift + 1'b1;
      end else if (list_done) begin
        walk_on <= 1'b0;
      end else if (walk_read) begin
        walk_index <= walk_index + 1'b1;
        if ((walk_pass == PASS_DRAIN) ? (walk_index == last_carrier)
                                      : (32'(walk_index) + 1 == 32'(list_size))) begin
          walk_stop <= 1'b1;
        end
      end
    end
  end

  // Entries back from the RAMs become candidates
  logic                           entry_valid;
  logic                           entry_end;
  logic           [CARRIER_W-1:0] entry_carrier;
  scv_map_entry_t                 entry_map;

  assign entry_valid = read_pipe[1] && (read_gen[1] == walk_gen) && walk_on;
  // Table word layout: [3:0] SP per phase, [4] CP, [5] TPS, [6] reference bit, [7] active
  always_comb begin
    entry_map.sp      = map_rdata[3:0];
    entry_map.cp      = map_rdata[4];
    entry_map.tps     = map_rdata[5];
    entry_map.ref_bit = map_rdata[6];
    entry_map.active  = map_rdata[7];
  end
  assign entry_carrier = (walk_pass == PASS_DRAIN) ? read_index[1] : cpl_rdata[CARRIER_W-1:0];
  assign entry_end     = (walk_pass == PASS_DRAIN) ? read_final[1]
                                                   : (cpl_rdata[CPL_W-1] || read_final[1]);
  assign list_done     = (entry_valid && entry_end && walk_pass != PASS_SEARCH)
                       || (dummy_pending && walk_pass == PASS_SEARCH);

  always_comb begin
    queue_push = 1'b0;
    queue_data = '0;
    queue_data.pass = walk_pass;
    queue_data.shift = walk_shift;
    if (dummy_pending) begin
      queue_push            = 1'b1;
      queue_data.dummy      = 1'b1;
      queue_data.band_start = 1'b1;
      queue_data.last       = (walk_shift == shift_last);
    end else if (entry_valid) begin
      queue_data.carrier = entry_carrier;
      queue_data.index = LIST_W'(read_index[1]);
      queue_data.map = entry_map;
      queue_data.band_start = list_first
                            || ((32'(entry_carrier) >> SUBBAND_LOG2) != (32'(prev_carrier) >> SUBBAND_LOG2));
      queue_data.last = entry_end && (walk_pass != PASS_SEARCH);
      queue_push = (walk_pass != PASS_DRAIN) || entry_map.active;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dummy_pending <= 1'b0;
      prev_carrier  <= '0;
      list_first    <= 1'b1;
      drain_walked  <= 1'b0;
    end else begin
      // A dummy read follows each shift's list, closing its last sub-band
      dummy_pending <= entry_valid && entry_end && (walk_pass == PASS_SEARCH);
      if (walk_start || list_done) begin
        list_first <= 1'b1;
      end else if (entry_valid) begin
        list_first   <= 1'b0;
        prev_carrier <= entry_carrier;
      end
      if (walk_start) begin
        drain_walked <= 1'b0;
      end else if (entry_valid && entry_end && walk_pass == PASS_DRAIN) begin
        drain_walked <= 1'b1;
      end
    end
  end

  scv_fifo #(
      .data_t(cand_t),
      .DEPTH (QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (queue_push),
      .push_data(queue_data),
      .pop      (queue_pop),
      .head     (queue_head),
      .empty    (queue_empty),
      .full     (queue_full),
      .count    (queue_count)
  );

  // ---------------------------------------------------------------------------
  // Buffer requests
  // ---------------------------------------------------------------------------
  logic                                req_valid_q;
  hdr_t                                req_hdr;
  logic [                         1:0] issue_wait;
  logic                                issue_ok;
  logic                                issue_last;
  logic                                inflight_push;
  logic                                inflight_pop;
  hdr_t                                inflight_head;
  logic                                inflight_empty;
  logic                                inflight_full;
  logic [$clog2(INFLIGHT_DEPTH+1)-1:0] inflight_count;
  logic [     $clog2(OUT_DEPTH+1)-1:0] drain_pending;
  logic                                drain_first;
  logic [                STORE_AW-1:0] tps_index;
  logic [               CARRIER_W-1:0] bin_sum;

  always_comb begin
    issue_ok = !queue_empty && (issue_wait == '0)
             && (32'(inflight_count) + 32'(req_valid_q) < INFLIGHT_DEPTH)
             && !req_valid_q;
    issue_last = queue_head.last;
    if (queue_head.pass == PASS_DRAIN) begin
      issue_ok   = issue_ok && ((queue_count > 1) || drain_walked)
                 && (32'(out_count) + 32'(drain_pending) < OUT_DEPTH);
      issue_last = drain_walked && (queue_count == 1);
    end
    queue_pop = issue_ok;
    bin_sum   = queue_head.carrier - centre + CARRIER_W'(applied_offset) + CARRIER_W'(queue_head.shift);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q   <= 1'b0;
      req_hdr       <= '0;
      issue_wait    <= '0;
      drain_first   <= 1'b1;
      tps_index     <= '0;
      drain_pending <= '0;
    end else begin
      if (issue_wait != '0) begin
        issue_wait <= issue_wait - 1'b1;
      end
      if (req_valid_q && buf_req_ready) begin
        req_valid_q <= 1'b0;
      end
      if (setup) begin
        drain_first <= 1'b1;
        tps_index   <= '0;
      end
      if (issue_ok) begin
        req_valid_q <= 1'b1;
        req_hdr.pass <= queue_head.pass;
        req_hdr.carrier <= queue_head.carrier;
        req_hdr.bin <= bin_sum & bin_mask;
        req_hdr.map <= queue_head.map;
        req_hdr.band_start <= queue_head.band_start;
        req_hdr.last <= issue_last;
        req_hdr.dummy <= queue_head.dummy;
        req_hdr.shift <= queue_head.shift;
        req_hdr.first <= (queue_head.pass == PASS_DRAIN) && drain_first;
        req_hdr.store_index  <= (queue_head.pass == PASS_DRAIN) ? STORE_AW'(CP_LIST_8K) + tps_index
                                                                : STORE_AW'(queue_head.index);
        issue_wait <= (queue_head.pass == PASS_DRAIN) ? 2'(CELL_CYCLES - 1) : 2'd1;
        if (queue_head.pass == PASS_DRAIN) begin
          drain_first <= 1'b0;
          if (queue_head.map.tps) begin
            tps_index <= tps_index + 1'b1;
          end
        end
      end
      drain_pending <= drain_pending + $bits(
          drain_pending
      )'(issue_ok && queue_head.pass == PASS_DRAIN) - $bits(
          drain_pending
      )'(cell_push);
    end
  end

  assign buf_req_valid = req_valid_q;
  always_comb begin
    buf_req     = '0;
    buf_req.bin = req_hdr.bin;
  end
  assign inflight_push = req_valid_q && buf_req_ready;

  scv_fifo #(
      .data_t(hdr_t),
      .DEPTH (INFLIGHT_DEPTH)
  ) u_inflight (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (inflight_push),
      .push_data(req_hdr),
      .pop      (inflight_pop),
      .head     (inflight_head),
      .empty    (inflight_empty),
      .full     (inflight_full),
      .count    (inflight_count)
  );

  assign inflight_pop = buf_rsp_valid;
  assign rsp_hdr = inflight_head;
  assign idle = !walk_on && queue_empty && !req_valid_q && inflight_empty && (drain_pending == '0);


`ifndef SYNTHESIS
  a_buf_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (buf_req_valid && !buf_req_ready) |=> (buf_req_valid && $stable(
      buf_req
  )));

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) buf_rsp_valid |-> !inflight_empty);

  a_inflight_room :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_push |-> !inflight_full);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full);
`endif

endmodule
