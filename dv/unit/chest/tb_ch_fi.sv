// Frequency-interpolator bias bench: noise-free symbols through scv_chest
module tb_ch_fi;
  import scv_pkg::*;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  scv_tb_harness #(
      .RESET_CYCLES    (5),
      .WATCHDOG_DEFAULT(2_000_000)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  scv_cfg_t                cfg;
  logic                    in_valid;
  logic                    in_ready;
  scv_cell_t               in_cell;
  logic                    out_valid;
  scv_chcell_t             out_cell;
  logic                    cir_start_valid;
  scv_cir_start_t          cir_start;
  logic                    aux_req_valid;
  scv_aux_req_t            aux_req;
  scv_chest_result_t       result;
  logic              [1:0] busy_modes;

  scv_chest #(
      .cell_t   (scv_cell_t),
      .chcell_t (scv_chcell_t),
      .aux_req_t(scv_aux_req_t),
      .aux_rsp_t(scv_aux_rsp_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in_cell        (in_cell),
      .out_valid      (out_valid),
      .out_ready      (1'b1),
      .out_cell       (out_cell),
      .flush          (1'b0),
      .frame_count    ('0),
      .plateau_lead   ('0),
      .plateau_trail  ('0),
      .cir_start_valid(cir_start_valid),
      .cir_start_ready(1'b1),
      .cir_start      (cir_start),
      .aux_req_valid  (aux_req_valid),
      .aux_req_ready  (1'b1),
      .aux_req        (aux_req),
      .aux_rsp_valid  (1'b0),
      .aux_rsp        ('0),
      .cir_done       (1'b0),
      .cir_exponent   ('0),
      .result         (result),
      .busy_modes     (busy_modes)
  );

  // The impulse response would move the centre onto a lone path, so the bench
  // holds it at the middle of the set's span instead. The transform is never
  // answered, so no result competes with the held centre.
  int num_symbols;
  int carriers;
  int mode;
  int fi_set;
  int centre;
  int expected;
  int fd_in;
  int fd_out;
  string dir;

  initial begin
    if (!$value$plusargs("data=%s", dir)) dir = "data";
    fd_in = $fopen({dir, "/cells_in.txt"}, "r");
    if (fd_in == 0) $fatal(1, "cannot open %s/cells_in.txt", dir);
    void'($fscanf(
        fd_in, "%d %d %d %d %d %d", num_symbols, carriers, mode, fi_set, centre, expected
    ));
    force u_dut.cir_centre = WIN_OFS_W'(centre);
  end

  // Input: whole symbols, a restart on the first
  initial begin
    cfg = '0;
    in_valid = 1'b0;
    in_cell = '0;
    wait ($time > 0 && rst_n === 1'b1);
    for (int s = 0; s < num_symbols; s++) begin
      for (int k = 0; k < carriers; k++) begin
        int kind, ref_bit, grid, y0r, y0i, y1r, y1i;
        void'($fscanf(fd_in, "%d %d %d %d %d %d %d", kind, ref_bit, grid, y0r, y0i, y1r, y1i));
        @(negedge clk);
        in_valid = 1'b1;
        in_cell = '0;
        in_cell.hdr.tag.count = SYM_CNT_W'(200 + s);
        in_cell.hdr.tag.sp_phase = 2'((200 + s) % 4);
        in_cell.hdr.tag.cfg.mode = scv_mode_e'(mode);
        in_cell.hdr.tag.cfg.fi_set = 2'(fi_set);
        in_cell.hdr.tag.flags.restart = (s == 0);
        in_cell.hdr.carrier = CARRIER_W'(k);
        in_cell.hdr.kind = scv_cell_type_e'(kind);
        in_cell.hdr.ref_bit = ref_bit[0];
        in_cell.hdr.grid = grid[0];
        in_cell.hdr.first = (k == 0);
        in_cell.hdr.last = (k == carriers - 1);
        in_cell.y[0].re = CELL_W'(y0r);
        in_cell.y[0].im = CELL_W'(y0i);
        in_cell.y[1].re = CELL_W'(y1r);
        in_cell.y[1].im = CELL_W'(y1i);
        @(posedge clk);
        while (!in_ready) @(posedge clk);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
  end

  // Output: every estimate to a file, checked against the channel in NumPy
  int received = 0;

  initial begin
    fd_out = $fopen({dir, "/h_out.txt"}, "w");
    if (fd_out == 0) $fatal(1, "cannot write %s/h_out.txt", dir);
    wait ($time > 0 && rst_n === 1'b1);
    while (received < expected) begin
      @(posedge clk);
      if (out_valid) begin
        int values[4];
        values = '{
            int'(out_cell.h[0].re),
            int'(out_cell.h[0].im),
            int'(out_cell.h[1].re),
            int'(out_cell.h[1].im)
        };
        $fdisplay(fd_out, "%0d %0d %0d %0d %0d %0d", int'(out_cell.hdr.tag.count),
                  int'(out_cell.hdr.carrier), values[0], values[1], values[2], values[3]);
        received++;
      end
    end
    $fclose(fd_out);
    $display("tb_ch_fi: %0d estimates written, set %0d, centre %0d, %0d cycles", received, fi_set,
             centre, cycle);
    $finish;
  end

endmodule
