// Refill unit bench: records and cells from files, output and rebuilt samples to files
module tb_refill;
  import scv_pkg::*;
  import scv_refill_pkg::*;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  scv_tb_harness #(
      .WATCHDOG_DEFAULT(8_000_000)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  scv_cfg_t             cfg;
  logic                 flush;
  logic                 blank_valid;
  logic                 blank_ready;
  scv_blank_rec_t       blank_rec;
  logic                 in_valid;
  logic                 in_ready;
  scv_chcell_t          in_cell;
  logic                 out_valid;
  logic                 out_ready;
  scv_chcell_t          out_cell;
  logic           [1:0] busy_modes;

  scv_refill dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .flush      (flush),
      .blank_valid(blank_valid),
      .blank_ready(blank_ready),
      .blank_rec  (blank_rec),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_cell    (in_cell),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_cell   (out_cell),
      .busy_modes (busy_modes)
  );

  string stim;
  string out_name;
  string sample_name;
  int    out_file;
  int    sample_file;
  int    ready_pct;
  int    gap_pct;
  int    seen_cells;
  logic  records_done;
  logic  cells_done;

  initial begin
    if (!$value$plusargs("stim=%s", stim)) $fatal(1, "no +stim");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out");
    if (!$value$plusargs("samples=%s", sample_name)) $fatal(1, "no +samples");
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 60;
    out_file = $fopen(out_name, "w");
    sample_file = $fopen(sample_name, "w");
    if (out_file == 0 || sample_file == 0) $fatal(1, "cannot write the output files");
  end

  // Records, all of them ahead of the cells, pushed again after a reset. The
  // records after a flush line are held back until that flush.
  int rec_fields[$][7];
  int rec_next;
  int rec_restart;
  int rec_limit;
  int flush_index;
  int flush_count;
  logic abort;

  initial begin
    int f;
    int row[7];
    string word;
    flush_index = -1;
    flush_count = -1;
    f = $fopen({stim, ".rec"}, "r");
    if (f == 0) $fatal(1, "cannot read %s.rec", stim);
    while ($fscanf(f, "%s %d %d %d %d %d %d %d", word, row[0], row[1], row[2], row[3], row[4], row[5],
                   row[6]) == 8) begin
      if (word == "flush") begin
        flush_index = rec_fields.size();
        flush_count = row[0];
      end else begin
        rec_fields.push_back(row);
      end
    end
    $fclose(f);
    rec_limit = (flush_index >= 0) ? flush_index : rec_fields.size();
  end

  assign records_done = (rec_next == rec_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_valid <= 1'b0;
      rec_next    <= rec_restart;
    end else begin
      int next;
      next = (blank_valid && blank_ready) ? rec_next + 1 : rec_next;
      if (blank_valid && blank_ready) rec_next <= next;
      // Back-to-back records as the framer sends them, with random gaps
      if ((!blank_valid || blank_ready) && next < rec_limit && $urandom_range(99) >= 30) begin
        blank_valid        <= 1'b1;
        blank_rec.count    <= SYM_CNT_W'(rec_fields[next][0]);
        blank_rec.instant  <= 1'(rec_fields[next][1]);
        blank_rec.branches <= NUM_BRANCHES'(rec_fields[next][2]);
        blank_rec.position <= BLANK_POS_W'(rec_fields[next][3]);
        blank_rec.phase    <= PHASE_W'(rec_fields[next][4]);
        blank_rec.overflow <= 1'(rec_fields[next][5]);
        blank_rec.last     <= 1'(rec_fields[next][6]);
      end else if (blank_valid && blank_ready) begin
        blank_valid <= 1'b0;
      end
    end
  end

  // Reset in mid-traffic: the symbol being sent is given up, and the records
  // of the symbols after it are sent again
  longint unsigned reset_at;
  int              sending;
  logic            resetting;

  initial begin
    resetting   = 1'b0;
    abort       = 1'b0;
    rec_restart = 0;
    blank_rec   = '0;
    if ($value$plusargs("reset_at=%d", reset_at)) begin
      wait (cycle == reset_at);
      abort = 1'b1;
      rec_restart = rec_limit;
      for (int i = rec_limit - 1; i >= 0; i--) begin
        if (rec_fields[i][0] > sending) rec_restart = i;
      end
      resetting = 1'b1;
      $fwrite(out_file, "#reset %0d %0d\n", cycle, sending);
      u_harness.apply_reset(8);
      resetting = 1'b0;
    end
  end

  // Cells
  longint unsigned first_in[int];

  initial begin
    int f;
    int count, mode, constel, alpha, offset, zif, cells;
    int carrier, kind, ref_bit, grid, first, last, last_data;
    int y0r, y0i, y1r, y1i, h0r, h0i, h1r, h1i;
    string word;
    cfg = '0;
    cfg.input_zif = 1'b1;
    flush = 1'b0;
    in_valid = 1'b0;
    in_cell = '0;
    cells_done = 1'b0;
    sending = -1;
    @(posedge rst_n);
    f = $fopen({stim, ".cells"}, "r");
    if (f == 0) $fatal(1, "cannot read %s.cells", stim);
    while ($fscanf(f, "%s %d %d %d %d %d %d %d", word, count, mode, constel, alpha, offset, zif, cells) == 8)
    begin
      scv_tag_t tag;
      logic     given_up;
      tag = '0;
      tag.count = SYM_CNT_W'(count);
      tag.win_offset = WIN_OFS_W'(offset);
      tag.blank_count = BLANK_CNT_W'(count);
      tag.cfg.mode = scv_mode_e'(mode);
      tag.cfg.constel = scv_const_e'(constel);
      tag.cfg.alpha = scv_alpha_e'(alpha);
      tag.flags.deliver = 1'b1;
      while (resetting || !rst_n || !records_done) @(posedge clk);
      // Re-synchronization: the queue is emptied, then the later lists arrive
      if (count == flush_count) begin
        while (blank_valid) @(posedge clk);
        flush <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
        $fwrite(out_file, "#flush %0d %0d\n", cycle, count);
        rec_limit = rec_fields.size();
        while (!records_done) @(posedge clk);
      end
      abort = 1'b0;
      sending = count;
      given_up = 1'b0;
      for (int c = 0; c < cells; c++) begin
        if ($fscanf(f, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", carrier, kind, ref_bit, grid, first,
                    last, last_data, y0r, y0i, y1r, y1i, h0r, h0i, h1r, h1i) != 15) begin
          $fatal(1, "short cell line in symbol %0d", count);
        end
        if (given_up || abort) begin
          given_up = 1'b1;
          continue;
        end
        @(posedge clk);
        while ($urandom_range(99) < gap_pct) @(posedge clk);
        if (c == 0) cfg.input_zif <= 1'(zif);
        in_valid <= 1'b1;
        in_cell.hdr.tag <= tag;
        in_cell.hdr.carrier <= CARRIER_W'(carrier);
        in_cell.hdr.kind <= scv_cell_type_e'(kind);
        in_cell.hdr.ref_bit <= 1'(ref_bit);
        in_cell.hdr.grid <= 1'(grid);
        in_cell.hdr.first <= 1'(first);
        in_cell.hdr.last <= 1'(last);
        in_cell.hdr.last_data <= 1'(last_data);
        in_cell.y[0] <= '{re: CELL_W'(y0r), im: CELL_W'(y0i)};
        in_cell.y[1] <= '{re: CELL_W'(y1r), im: CELL_W'(y1i)};
        in_cell.h[0] <= '{re: CHAN_W'(h0r), im: CHAN_W'(h0i)};
        in_cell.h[1] <= '{re: CHAN_W'(h1r), im: CHAN_W'(h1i)};
        do @(posedge clk); while (!(in_ready && rst_n) && !abort);
        if (c == 0 && !abort) first_in[count] = cycle;
        in_valid <= 1'b0;
        if (abort) given_up = 1'b1;
      end
    end
    $fclose(f);
    cells_done = 1'b1;
  end

  // Output with random backpressure
  longint unsigned first_out;

  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      int v[8];
      v[0] = int'(out_cell.y[0].re);
      v[1] = int'(out_cell.y[0].im);
      v[2] = int'(out_cell.y[1].re);
      v[3] = int'(out_cell.y[1].im);
      v[4] = int'(out_cell.h[0].re);
      v[5] = int'(out_cell.h[0].im);
      v[6] = int'(out_cell.h[1].re);
      v[7] = int'(out_cell.h[1].im);
      $fwrite(out_file, "%0d %0d %0d %0d %0d %0d %0d %0d", out_cell.hdr.tag.count,
              out_cell.hdr.carrier, out_cell.hdr.kind, out_cell.hdr.ref_bit, out_cell.hdr.grid,
              out_cell.hdr.first, out_cell.hdr.last, out_cell.hdr.last_data);
      for (int i = 0; i < 8; i++) $fwrite(out_file, " %0d", v[i]);
      $fwrite(out_file, " %0d %0d\n", out_cell.hdr.tag.blank_count,
              int'(out_cell.hdr.tag.win_offset));
      seen_cells <= seen_cells + 1;
      if (out_cell.hdr.first) first_out <= cycle;
      if (out_cell.hdr.last) begin
        $fwrite(out_file, "#latency %0d %0d %0d %0d\n", out_cell.hdr.tag.count,
                first_in[int'(out_cell.hdr.tag.count)], out_cell.hdr.first ? cycle : first_out, cycle);
      end
    end
  end

  initial seen_cells = 0;

  // Rebuilt samples as they leave the mirror trip, one line per blanked branch
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_snoop
    logic took;
    int   slot_index;
    always @(posedge clk) begin
      if (!rst_n) begin
        took <= 1'b0;
        slot_index <= 0;
      end else begin
        took <= (dut.g_lane[l].u_lane.stage_mark[4].trip == TRIP_MIRROR);
        if (dut.g_lane[l].u_lane.stage_mark[4].trip == TRIP_MIRROR) begin
          slot_index <= dut.g_lane[l].u_lane.stage_mark[4].first ? 1 : slot_index + 1;
        end
        if (took && dut.g_lane[l].u_lane.stage_item[5].valid) begin
          for (int b = 0; b < NUM_BRANCHES; b++) begin
            if (dut.g_lane[l].u_lane.stage_item[5].branches[b]) begin
              int sample_re, sample_im;
              sample_re = int'(dut.g_lane[l].u_lane.stage_item[5].acc_re[b]);
              sample_im = int'(dut.g_lane[l].u_lane.stage_item[5].acc_im[b]);
              $fwrite(sample_file, "%0d %0d %0d %0d %0d %0d\n", dut.tag_q.count, l, slot_index - 1, b,
                      sample_re, sample_im);
            end
          end
        end
      end
    end
  end

  // End of test
  initial begin
    wait (cells_done);
    forever begin
      @(posedge clk);
      if (!in_valid && busy_modes == '0 && !out_valid) begin
        repeat (50) @(posedge clk);
        if (busy_modes == '0 && !out_valid) break;
      end
    end
    $fclose(out_file);
    $fclose(sample_file);
    $display("tb_refill: %0d cells out after %0d cycles", seen_cells, cycle);
    $finish;
  end

endmodule
