// scv_fft unit testbench: framer scenarios, buffer reads and CIR transforms
interface fft_if (
    input logic clk
);
  import scv_pkg::*;

  logic                            rst_n;
  scv_cfg_t                        cfg;
  logic                            in_valid;
  scv_rsample_t                    in_sample;
  logic                            gap;
  scv_framer_cmd_t                 framer_cmd;
  logic                            move_valid;
  logic signed     [WIN_OFS_W-1:0] move_samples;
  logic                            boundary;
  scv_tag_t                        boundary_tag;
  logic                            overrun;
  logic                            gap_drop;
  logic            [         31:0] sym_cycles;
  logic                            sym_cycles_valid;
  logic                            blank_valid;
  logic                            blank_ready;
  scv_blank_rec_t                  blank_rec;
  logic                            sym_valid;
  logic                            sym_ready;
  scv_sym_ready_t                  sym_info;
  logic                            buf_req_valid;
  logic                            buf_req_ready;
  scv_buf_req_t                    buf_req;
  logic                            buf_rsp_valid;
  scv_buf_rsp_t                    buf_rsp;
  logic                            sym_release;
  logic                            cir_start_valid;
  logic                            cir_start_ready;
  scv_cir_start_t                  cir_start;
  logic                            aux_req_valid;
  logic                            aux_req_ready;
  scv_aux_req_t                    aux_req;
  logic                            aux_rsp_valid;
  scv_aux_rsp_t                    aux_rsp;
  logic                            cir_done;
  logic            [    EXP_W-1:0] cir_exponent;
  logic            [          1:0] busy_modes;
  // Resets in mid-traffic are applied by the shared harness on request
  int unsigned                     reset_requests;
  int unsigned                     reset_cycles;
endinterface

package tb_fft_pkg;
  import scv_pkg::*;
  import tb_fft_engine_pkg::*;

  localparam int unsigned IDLE_STROBE_PERIOD = 4096;
  localparam int unsigned SYMBOL_PERIOD_8K_1_32 = 388_608;

  function automatic real sqnr_db(real signal, real noise);
    if (noise == 0.0) return 200.0;
    return 10.0 * $log10(signal / noise);
  endfunction

  class framer_run;
    int     at;
    int     mode;
    int     guard;
    longint start;
  endclass

  // Scenario from the reference model; events are keyed by window strobe
  class scenario;
    int        cycles;
    int        int_offset;
    int        sp_offset;
    bit        cir_release;
    bit        cycle_check;
    framer_run runs              [$];
    int        move_samples[int];
    int        gap_offset[int];
    int        hold_window[int];
    int        hold_offset[int];
    int        stop_offset[int];
    int        reset_offset[int];
    int        reset_cycles[int];

    function void read(string path);
      int     fd;
      string  key;
      longint value;
      int     a;
      int     b;
      int     c;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      forever begin
        if ($fscanf(fd, "%s", key) != 1) $fatal(1, "scenario %s has no end line", path);
        if (key == "end") break;
        case (key)
          "run": begin
            framer_run run;
            run = new();
            void'($fscanf(fd, "%d %d %d %d", run.at, run.mode, run.guard, run.start));
            runs.push_back(run);
          end
          "move": begin
            void'($fscanf(fd, "%d %d", a, b));
            move_samples[a] = b;
          end
          "gap": begin
            void'($fscanf(fd, "%d %d", a, b));
            gap_offset[a] = b;
          end
          "stop": begin
            void'($fscanf(fd, "%d %d", a, b));
            stop_offset[a] = b;
          end
          "hold": begin
            void'($fscanf(fd, "%d %d %d", a, b, c));
            hold_window[a] = b;
            hold_offset[a] = c;
          end
          "reset": begin
            void'($fscanf(fd, "%d %d %d", a, b, c));
            reset_offset[a] = b;
            reset_cycles[a] = c;
          end
          default: begin
            void'($fscanf(fd, "%d", value));
            case (key)
              "cycles":      cycles = int'(value);
              "int_offset":  int_offset = int'(value);
              "sp_offset":   sp_offset = int'(value);
              "cir_mode":    cir_release = value != 0;
              "cycle_check": cycle_check = value != 0;
              default:       $fatal(1, "unknown scenario key %s", key);
            endcase
          end
        endcase
      end
      $fclose(fd);
    endfunction
  endclass

  class expected_symbol;
    int count;
    int log2_size;
    int win_offset;
    bit overrun;
    bit gap;
    int blanks;
    longint win_start;
    real value_re[2][];
    real value_im[2][];
  endclass

  // Shared state of the environment
  class tb_state;
    int          errors;
    int          window_strobes;
    int          local_strobes;
    int          samples_sent;
    int          strobe_sample[int];
    bit          stimulus_done;
    int          symbols_checked;
    int          cir_checked;
    int          overruns;
    int          gap_drops;
    int          resets;
    int          reset_checks;
    int          sym_accepted;
    int          release_count;
    int unsigned cycles_seen           [$];
    longint      window_end_cycle[int];
    longint      measured              [$];
    int          last_released;
    int          blank_lists           [$];
    int          blank_records;

    function void fail(string message);
      errors++;
      $display("FAIL: %s", message);
    endfunction
  endclass

  // Sample stream, framer commands, stops, gaps and resets
  class sample_driver;
    virtual fft_if vif;
    scenario       scen;
    tb_state       state;
    int            re         [2][];
    int            im         [2][];
    bit            blank      [2][];
    longint        index0;
    event          reset_done;

    function new(virtual fft_if vif, scenario scen, tb_state state);
      this.vif   = vif;
      this.scen  = scen;
      this.state = state;
    endfunction

    function void read(string path);
      int fd;
      int total;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      if ($fscanf(fd, "%d %d", index0, total) != 2) $fatal(1, "bad header in %s", path);
      for (int b = 0; b < 2; b++) begin
        re[b]    = new[total];
        im[b]    = new[total];
        blank[b] = new[total];
      end
      for (int n = 0; n < total; n++) begin
        int bl0;
        int bl1;
        if ($fscanf(
                fd, "%d %d %d %d %d %d", re[0][n], im[0][n], bl0, re[1][n], im[1][n], bl1
            ) != 6) begin
          $fatal(1, "short stimulus %s", path);
        end
        blank[0][n] = bl0[0];
        blank[1][n] = bl1[0];
      end
      $fclose(fd);
    endfunction

    function bit event_due(int strobe, int offset);
      return state.strobe_sample.exists(strobe) &&
          state.samples_sent == state.strobe_sample[strobe] + offset;
    endfunction

    // Reset in mid-traffic, with accesses pending on every port while it is
    // asserted and in the first cycle after it ends
    task automatic pulse_reset(int cycles);
      scv_fft_word_t word;
      bit            accepted;
      word.re = FFT_W'(12345);
      word.im = FFT_W'(-777);
      vif.reset_cycles = cycles;
      vif.reset_requests++;
      @(negedge vif.rst_n);
      vif.framer_cmd.run      <= 1'b0;
      vif.aux_req_valid       <= 1'b1;
      vif.aux_req.write       <= 1'b1;
      vif.aux_req.addr        <= CARRIER_W'(2);
      vif.aux_req.data        <= word;
      vif.cir_start_valid     <= 1'b1;
      vif.cir_start.log2_size <= 4'(6);
      state.resets++;
      repeat (cycles) begin
        @(posedge vif.clk);
        if (vif.aux_req_ready || vif.cir_start_ready || vif.buf_req_ready || vif.sym_valid) begin
          state.fail("a port is open while the unit is in reset");
        end
        if (vif.busy_modes != 2'b00 || vif.boundary)
          state.fail("busy_modes or boundary during reset");
      end
      @(posedge vif.rst_n);
      vif.cir_start_valid <= 1'b0;
      @(posedge vif.clk);
      if (vif.buf_req_ready || vif.sym_valid)
        state.fail("buffer port open after reset without a symbol");

      // The aux write waits for the port and then lands
      accepted = 0;
      repeat (4) begin
        @(posedge vif.clk);
        if (vif.aux_req_ready && !accepted) begin
          accepted = 1;
          vif.aux_req_valid <= 1'b1;
          vif.aux_req.write <= 1'b0;
        end else if (accepted) begin
          vif.aux_req_valid <= 1'b0;
        end
      end
      vif.aux_req_valid <= 1'b0;
      repeat (4) @(posedge vif.clk);
      if (!accepted) state.fail("aux write not accepted after reset");
      else if (vif.aux_rsp.data != word) state.fail("aux word written after reset not read back");
      state.reset_checks++;
      ->reset_done;
    endtask

    task automatic run();
      vif.framer_cmd <= '0;
      for (int n = 0; n < re[0].size(); n++) begin
        repeat (scen.cycles - 1) @(posedge vif.clk);
        foreach (scen.runs[r]) begin
          if (n == scen.runs[r].at) begin
            vif.framer_cmd.run           <= 1'b1;
            vif.framer_cmd.mode          <= scv_mode_e'(scen.runs[r].mode);
            vif.framer_cmd.guard         <= scv_guard_e'(scen.runs[r].guard);
            vif.framer_cmd.start         <= RSI_W'(scen.runs[r].start);
            vif.framer_cmd.int_offset    <= INT_OFS_W'(scen.int_offset);
            vif.framer_cmd.sp_offset     <= 2'(scen.sp_offset);
            vif.framer_cmd.flags         <= '0;
            vif.framer_cmd.flags.deliver <= 1'b1;
          end
        end
        foreach (scen.stop_offset[strobe]) begin
          if (event_due(strobe, scen.stop_offset[strobe])) vif.framer_cmd.run <= 1'b0;
        end
        foreach (scen.gap_offset[strobe]) begin
          if (event_due(strobe, scen.gap_offset[strobe])) vif.gap <= 1'b1;
        end
        foreach (scen.reset_offset[strobe]) begin
          if (event_due(strobe, scen.reset_offset[strobe])) begin
            fork
              pulse_reset(scen.reset_cycles[strobe]);
            join_none
          end
        end
        @(posedge vif.clk);
        vif.in_valid        <= 1'b1;
        vif.in_sample.index <= RSI_W'(index0 + n);
        for (int b = 0; b < 2; b++) begin
          vif.in_sample.branch[b].value.re <= SAMPLE_W'(re[b][n]);
          vif.in_sample.branch[b].value.im <= SAMPLE_W'(im[b][n]);
          vif.in_sample.branch[b].blank    <= blank[b][n];
        end
        state.samples_sent++;
        if (state.window_strobes > 0) begin
          int strobe;
          strobe = state.window_strobes - 1;
          if (state.samples_sent == state.strobe_sample[strobe] + (1 << fft_log2(
                  vif.framer_cmd.mode
              )) - 1) begin
            state.window_end_cycle[strobe] = $time / 2;
          end
        end
        @(posedge vif.clk);
        vif.in_valid <= 1'b0;
        vif.gap      <= 1'b0;
      end
      vif.framer_cmd.run <= 1'b0;
      state.stimulus_done = 1;
    endtask
  endclass

  // Boundary strobes: commit emulation, tag snapshot, idle period, window moves
  class boundary_monitor;
    virtual fft_if vif;
    scenario       scen;
    tb_state       state;
    int            idle_intervals;
    int            strobes;

    function new(virtual fft_if vif, scenario scen, tb_state state);
      this.vif   = vif;
      this.scen  = scen;
      this.state = state;
    endfunction

    task automatic check_snapshot(int window, scv_const_e constel, scv_alpha_e alpha,
                                  scv_mode_e mode, scv_guard_e guard);
      scv_tag_t tag;
      repeat (2) @(posedge vif.clk);
      tag = vif.boundary_tag;
      if (tag.cfg.constel != constel || tag.cfg.alpha != alpha) begin
        state.fail($sformatf(
                   "tag snapshot of window %0d has constel %0d alpha %0d, committed %0d %0d",
                   window,
                   tag.cfg.constel,
                   tag.cfg.alpha,
                   constel,
                   alpha
                   ));
      end
      if (tag.cfg.mode != mode || tag.cfg.guard != guard) state.fail("boundary tag mode or guard");
      if (window >= 0) begin
        if (int'(tag.count) != window) begin
          state.fail($sformatf("boundary tag count %0d, window %0d", tag.count, window));
        end
        if (tag.sp_phase != 2'(window + scen.sp_offset)) state.fail("boundary tag sp_phase");
        if (int'(tag.int_offset) != scen.int_offset) state.fail("boundary tag int_offset");
        if (tag.cfg.odd != (1'(window) ^ vif.cfg.parity)) state.fail("boundary tag odd");
      end
    endtask

    task automatic run();
      longint last_idle;
      bit     have_idle;
      longint cycle;
      have_idle = 0;
      cycle = 0;
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (!vif.rst_n) begin
          state.local_strobes = 0;
          have_idle = 0;
        end
        if (vif.rst_n && vif.boundary) begin
          scv_const_e constel;
          scv_alpha_e alpha;
          int         window;
          strobes++;
          constel = scv_const_e'(strobes % 3);
          alpha   = scv_alpha_e'(strobes % 4);
          vif.cfg.constel <= constel;
          vif.cfg.alpha   <= alpha;
          if (vif.framer_cmd.run) begin
            int strobe;
            strobe = state.window_strobes;
            window = state.local_strobes;
            state.strobe_sample[strobe] = state.samples_sent;
            state.window_strobes++;
            state.local_strobes++;
            have_idle = 0;
            if (scen.move_samples.exists(strobe)) begin
              fork
                begin
                  repeat (3) @(posedge vif.clk);
                  vif.move_valid   <= 1'b1;
                  vif.move_samples <= WIN_OFS_W'(scen.move_samples[strobe]);
                  @(posedge vif.clk);
                  vif.move_valid <= 1'b0;
                end
              join_none
            end
          end else begin
            window = -1;
            if (have_idle) begin
              idle_intervals++;
              if (cycle - last_idle != IDLE_STROBE_PERIOD) begin
                state.fail($sformatf("idle strobe after %0d cycles", cycle - last_idle));
              end
            end
            have_idle = 1;
            last_idle = cycle;
          end
          fork
            check_snapshot(window, constel, alpha, vif.framer_cmd.mode, vif.framer_cmd.guard);
          join_none
        end
        if (vif.overrun) state.overruns++;
        if (vif.gap_drop) state.gap_drops++;
      end
    endtask
  endclass

  // Postsync stand-in: takes symbols, reads their bin_list and releases them
  class symbol_reader;
    virtual fft_if  vif;
    scenario        scen;
    tb_state        state;
    expected_symbol expected [$];
    int unsigned    seed;
    event           accepted;
    event           released;
    int             bin_list [$];
    scv_buf_rsp_t   responses[$];

    function new(virtual fft_if vif, scenario scen, tb_state state);
      this.vif = vif;
      this.scen = scen;
      this.state = state;
      seed = 7;
    endfunction

    function void read(string path);
      int fd;
      int total;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      if ($fscanf(fd, "%d", total) != 1) $fatal(1, "bad header in %s", path);
      for (int s = 0; s < total; s++) begin
        expected_symbol item;
        int             overrun;
        int             gap;
        int             size;
        item = new();
        if ($fscanf(
                fd,
                "%d %d %d %d %d %d %d",
                item.count,
                item.log2_size,
                item.win_offset,
                overrun,
                gap,
                item.blanks,
                item.win_start
            ) != 7) begin
          $fatal(1, "short expectation %s", path);
        end
        size         = 1 << item.log2_size;
        item.overrun = overrun[0];
        item.gap     = gap[0];
        for (int b = 0; b < 2; b++) begin
          item.value_re[b] = new[size];
          item.value_im[b] = new[size];
        end
        for (int m = 0; m < size; m++) begin
          void'($fscanf(
              fd,
              "%f %f %f %f",
              item.value_re[0][m],
              item.value_im[0][m],
              item.value_re[1][m],
              item.value_im[1][m]
          ));
        end
        expected.push_back(item);
      end
      $fclose(fd);
    endfunction

    task automatic collect();
      forever begin
        @(posedge vif.clk);
        if (vif.buf_rsp_valid) responses.push_back(vif.buf_rsp);
      end
    endtask

    function void plan_bins(int log2_size);
      int carriers;
      int size;
      size = 1 << log2_size;
      bin_list.delete();
      if (log2_size == FFT_LOG2_8K) begin
        // Pilot pass over a list of carriers, then the drain of the active ones
        carriers = CARRIERS_8K;
        for (int p = 0; p < 177; p++)
        bin_list.push_back((p * 37 - (carriers - 1) / 2) & (size - 1));
        for (int k = 0; k < carriers; k++)
        bin_list.push_back((k - (carriers - 1) / 2) & (size - 1));
      end else begin
        for (int m = 0; m < size; m++) bin_list.push_back(m);
      end
    endfunction

    task automatic check_symbol(expected_symbol item, scv_sym_ready_t info);
      scv_tag_t tag;
      tag = info.tag;
      if (int'(tag.count) != item.count)
        state.fail($sformatf("symbol count %0d, expected %0d", tag.count, item.count));
      // Its blank list has left by now; lists of windows lost to a reset are skipped
      while (state.blank_lists.size() != 0 && state.blank_lists[0] != int'(tag.count))
        void'(state.blank_lists.pop_front());
      if (state.blank_lists.size() == 0)
        state.fail($sformatf("no blank list for symbol %0d", tag.count));
      else void'(state.blank_lists.pop_front());
      if (int'(tag.win_offset) != item.win_offset) begin
        state.fail(
            $sformatf(
            "symbol %0d win_offset %0d, expected %0d", item.count, tag.win_offset, item.win_offset
            ));
      end
      if (tag.flags.overrun != item.overrun || tag.flags.gap != item.gap) begin
        state.fail($sformatf(
                   "symbol %0d flags overrun %0b gap %0b, expected %0b %0b",
                   item.count,
                   tag.flags.overrun,
                   tag.flags.gap,
                   item.overrun,
                   item.gap
                   ));
      end
      if (!tag.flags.deliver) state.fail("deliver flag not copied from the framer command");
      if (int'(tag.blank_count) != item.blanks) begin
        state.fail(
            $sformatf(
            "symbol %0d blank count %0d, expected %0d", item.count, tag.blank_count, item.blanks));
      end
      if (longint'(tag.win_start) != item.win_start) begin
        state.fail(
            $sformatf(
            "symbol %0d win_start %0d, expected %0d", item.count, tag.win_start, item.win_start));
      end
      if (tag.sp_phase != 2'(item.count + scen.sp_offset)) state.fail("symbol sp_phase");
      if (int'(tag.cfg.data_cells) != ((item.log2_size == FFT_LOG2_8K) ? 6048 : 1512))
        state.fail("symbol data_cells");
      if (int'(fft_log2(tag.cfg.mode)) != item.log2_size) state.fail("symbol mode");
    endtask

    task automatic run();
      vif.sym_ready     <= 1'b0;
      vif.buf_req_valid <= 1'b0;
      vif.sym_release   <= 1'b0;
      fork
        collect();
      join_none
      while (expected.size() != 0) begin
        expected_symbol item;
        scv_sym_ready_t info;
        real            signal[2];
        real            noise [2];
        int             index;

        do @(posedge vif.clk); while (!vif.sym_valid);
        repeat ($urandom(seed) % 20) @(posedge vif.clk);
        seed = $urandom(seed);
        info = vif.sym_info;
        vif.sym_ready <= 1'b1;
        @(posedge vif.clk);
        vif.sym_ready <= 1'b0;
        state.sym_accepted++;
        ->accepted;
        item = expected.pop_front();
        check_symbol(item, info);
        if (!vif.busy_modes[info.tag.cfg.mode])
          state.fail("busy_modes clear while a symbol is held");

        // Bin reads, one per cycle in the pilot pass and per four cycles in the drain
        plan_bins(item.log2_size);
        responses.delete();
        index = 0;
        foreach (bin_list[r]) begin
          vif.buf_req_valid <= 1'b1;
          vif.buf_req.bin   <= CARRIER_W'(bin_list[r]);
          @(posedge vif.clk);
          while (!vif.buf_req_ready) @(posedge vif.clk);
          vif.buf_req_valid <= 1'b0;
          if (item.log2_size == FFT_LOG2_8K && r >= 177)
            repeat (CELL_CYCLES - 1) @(posedge vif.clk);
          else if (item.log2_size != FFT_LOG2_8K && ($urandom(seed + r) % 8 == 0))
            @(posedge vif.clk);
        end
        repeat (8) @(posedge vif.clk);
        if (responses.size() != bin_list.size()) state.fail("buffer read responses missing");
        signal = '{0.0, 0.0};
        noise  = '{0.0, 0.0};
        foreach (responses[r]) begin
          for (int b = 0; b < 2; b++) begin
            real scale;
            real err_re;
            real err_im;
            scale  = 2.0 ** info.exponent[b];
            err_re = responses[r].branch[b].re * scale - item.value_re[b][bin_list[r]];
            err_im = responses[r].branch[b].im * scale - item.value_im[b][bin_list[r]];
            signal[b] += item.value_re[b][bin_list[r]] ** 2 + item.value_im[b][bin_list[r]] ** 2;
            noise[b] += err_re ** 2 + err_im ** 2;
          end
        end
        for (int b = 0; b < 2; b++) begin
          real sqnr;
          sqnr = sqnr_db(signal[b], noise[b]);
          $display("symbol %0d branch %0d exponent %0d SQNR %.1f dB over %0d bins", item.count, b,
                   info.exponent[b], sqnr, responses.size());
          if (sqnr < SQNR_MIN_DB)
            state.fail($sformatf("symbol %0d branch %0d SQNR %.1f dB", item.count, b, sqnr));
        end

        // Held release forces the overrun of a later window
        if (scen.hold_window.exists(item.count)) begin
          int window;
          window = scen.hold_window[item.count];
          while (!state.strobe_sample.exists(
              window
          ) ||
              state.samples_sent < state.strobe_sample[window] + scen.hold_offset[item.count]) begin
            @(posedge vif.clk);
          end
        end
        vif.sym_release <= 1'b1;
        @(posedge vif.clk);
        vif.sym_release <= 1'b0;
        state.release_count++;
        state.symbols_checked++;
        state.last_released = item.count;
        ->released;
      end
    endtask
  endclass

  // Chest stand-in: grid writes, CIR start, CIR reads
  class cir_agent;
    virtual fft_if vif;
    scenario       scen;
    tb_state       state;
    symbol_reader  reader;
    fft_case       cases  [$];
    int            runs;

    function new(virtual fft_if vif, scenario scen, tb_state state, symbol_reader reader);
      this.vif    = vif;
      this.scen   = scen;
      this.state  = state;
      this.reader = reader;
    endfunction

    function void read(string path);
      int fd;
      int total;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      if ($fscanf(fd, "%d\n", total) != 1) $fatal(1, "bad header in %s", path);
      for (int c = 0; c < total; c++) begin
        fft_case item;
        item = new();
        if (!item.read(fd)) $fatal(1, "short CIR case in %s", path);
        cases.push_back(item);
      end
      $fclose(fd);
    endfunction

    task automatic access (bit write, int addr, int re, int im);
      vif.aux_req_valid   <= 1'b1;
      vif.aux_req.write   <= write;
      vif.aux_req.addr    <= CARRIER_W'(addr);
      vif.aux_req.data.re <= FFT_W'(re);
      vif.aux_req.data.im <= FFT_W'(im);
      @(posedge vif.clk);
      while (!vif.aux_req_ready) @(posedge vif.clk);
      vif.aux_req_valid <= 1'b0;
    endtask

    task automatic one(fft_case item);
      int          out_re     [$];
      int          out_im     [$];
      int unsigned exponent;
      real         signal;
      real         noise;
      real         sqnr;
      longint      done_cycle;

      for (int n = 0; n < item.size(); n++) access (1'b1, n, item.in_re[n], item.in_im[n]);
      if (scen.cir_release) @(reader.released);
      vif.cir_start_valid     <= 1'b1;
      vif.cir_start.log2_size <= 4'(item.log2_size);
      @(posedge vif.clk);
      while (!vif.cir_start_ready) @(posedge vif.clk);
      vif.cir_start_valid <= 1'b0;
      do @(posedge vif.clk); while (!vif.cir_done);
      exponent   = vif.cir_exponent;
      done_cycle = $time / 2;
      fork
        begin
          for (int n = 0; n < item.size(); n++) access (1'b0, n, 0, 0);
        end
        begin
          while (out_re.size() < item.size()) begin
            @(posedge vif.clk);
            if (vif.aux_rsp_valid) begin
              out_re.push_back(int'(vif.aux_rsp.data.re));
              out_im.push_back(int'(vif.aux_rsp.data.im));
            end
          end
        end
      join
      signal = 0.0;
      noise  = 0.0;
      for (int n = 0; n < item.size(); n++) begin
        real err_re;
        real err_im;
        err_re = out_re[n] * (2.0 ** exponent) - item.exp_re[n];
        err_im = out_im[n] * (2.0 ** exponent) - item.exp_im[n];
        signal += item.exp_re[n] ** 2 + item.exp_im[n] ** 2;
        noise += err_re ** 2 + err_im ** 2;
      end
      sqnr = sqnr_db(signal, noise);
      $display("CIR N=%0d %-8s exponent %0d SQNR %.1f dB", item.size(), KIND_NAMES[item.kind],
               exponent, sqnr);
      if (sqnr < SQNR_MIN_DB) state.fail($sformatf("CIR N=%0d SQNR %.1f dB", item.size(), sqnr));
      state.cir_checked++;

      // Own measurement of the cycle use: window end to the end of the CIR
      if (scen.cycle_check && state.window_end_cycle.exists(state.last_released)) begin
        longint used;
        used = done_cycle - state.window_end_cycle[state.last_released];
        state.measured.push_back(used);
        if (used - longint'(vif.sym_cycles) > 8 || longint'(vif.sym_cycles) - used > 8) begin
          state.fail($sformatf("sym_cycles %0d, measured %0d", vif.sym_cycles, used));
        end
      end
    endtask

    task automatic run(int total_runs);
      vif.aux_req_valid   <= 1'b0;
      vif.cir_start_valid <= 1'b0;
      for (int r = 0; r < total_runs; r++) begin
        if (scen.cir_release) @(reader.accepted);
        one(cases[r%cases.size()]);
        runs++;
      end
    endtask
  endclass
endpackage

module tb_fft;
  import scv_pkg::*;
  import tb_fft_pkg::*;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  scv_tb_harness #(
      .HALF_PERIOD     (1),
      .RESET_CYCLES    (5),
      .WATCHDOG_DEFAULT(3_000_000)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  fft_if vif (.clk(clk));

  assign vif.rst_n = rst_n;

  initial begin
    wait (rst_n === 1'b1);
    forever begin
      @(vif.reset_requests);
      u_harness.apply_reset(vif.reset_cycles);
    end
  end

  scv_fft #(
      .rsample_t(scv_rsample_t),
      .buf_req_t(scv_buf_req_t),
      .buf_rsp_t(scv_buf_rsp_t),
      .aux_req_t(scv_aux_req_t),
      .aux_rsp_t(scv_aux_rsp_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (vif.rst_n),
      .cfg            (vif.cfg),
      .in_valid       (vif.in_valid),
      .in_sample      (vif.in_sample),
      .gap            (vif.gap),
      .framer_cmd     (vif.framer_cmd),
      .move_valid     (vif.move_valid),
      .move_samples   (vif.move_samples),
      .boundary       (vif.boundary),
      .boundary_tag   (vif.boundary_tag),
      .overrun        (vif.overrun),
      .gap_drop       (vif.gap_drop),
      .sym_cycles     (vif.sym_cycles),
      .sym_cycles_valid(vif.sym_cycles_valid),
      .blank_valid    (vif.blank_valid),
      .blank_ready    (vif.blank_ready),
      .blank_rec      (vif.blank_rec),
      .sym_valid      (vif.sym_valid),
      .sym_ready      (vif.sym_ready),
      .sym_info       (vif.sym_info),
      .buf_req_valid  (vif.buf_req_valid),
      .buf_req_ready  (vif.buf_req_ready),
      .buf_req        (vif.buf_req),
      .buf_rsp_valid  (vif.buf_rsp_valid),
      .buf_rsp        (vif.buf_rsp),
      .sym_release    (vif.sym_release),
      .cir_start_valid(vif.cir_start_valid),
      .cir_start_ready(vif.cir_start_ready),
      .cir_start      (vif.cir_start),
      .aux_req_valid  (vif.aux_req_valid),
      .aux_req_ready  (vif.aux_req_ready),
      .aux_req        (vif.aux_req),
      .aux_rsp_valid  (vif.aux_rsp_valid),
      .aux_rsp        (vif.aux_rsp),
      .cir_done       (vif.cir_done),
      .cir_exponent   (vif.cir_exponent),
      .busy_modes     (vif.busy_modes)
  );

  // Transform lengths seen on the engine
  int unsigned engine_cycles[string];
  int unsigned engine_begin;
  int unsigned cycle_count;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (u_dut.u_engine.start) engine_begin <= cycle_count;
    if (vif.rst_n && u_dut.u_engine.done) begin
      string key;
      int unsigned length;
      key = $sformatf("%0d %s", 1 << u_dut.u_engine.size_q,
                      u_dut.u_engine.inverse_q ? "inverse" : "forward");
      length = cycle_count - engine_begin;
      if (!engine_cycles.exists(key) || length > engine_cycles[key]) engine_cycles[key] = length;
    end
  end

  // Cycle use per symbol as reported on sym_cycles
  tb_state state;

  // Blank lists: no instants in this stimulus, so every list is a lone closing record
  always @(posedge clk) begin
    vif.blank_ready <= ($urandom_range(3) != 0);
    if (state != null && vif.rst_n && vif.blank_valid && vif.blank_ready) begin
      state.blank_records++;
      if (vif.blank_rec.instant || !vif.blank_rec.last || vif.blank_rec.overflow != '0)
        state.fail($sformatf(
                   "blank record of symbol %0d is not a lone closing record", vif.blank_rec.count));
      state.blank_lists.push_back(int'(vif.blank_rec.count));
    end
  end

  always @(posedge clk) begin
    if (state != null && vif.sym_cycles_valid) begin
      state.cycles_seen.push_back(vif.sym_cycles);
    end
  end

  initial begin
    scenario         scen;
    sample_driver    driver;
    boundary_monitor strobes;
    symbol_reader    reader;
    cir_agent        chest;
    string           name;
    int              expected_symbols;
    int              cir_runs;

    cycle_count = 0;
    if (!$value$plusargs("scenario=%s", name)) $fatal(1, "missing +scenario=NAME");

    state = new();
    scen  = new();
    scen.read({name, "_scen.txt"});
    driver  = new(vif, scen, state);
    strobes = new(vif, scen, state);
    reader  = new(vif, scen, state);
    chest   = new(vif, scen, state, reader);
    driver.read({name, "_stim.txt"});
    reader.read({name, "_expect.txt"});
    chest.read({name, "_cir.txt"});
    expected_symbols      = reader.expected.size();
    cir_runs              = scen.cir_release ? expected_symbols : chest.cases.size();

    vif.reset_requests    = 0;
    vif.cfg               = '0;
    vif.cfg.parity        = 1'b1;
    vif.cfg.data_cells_2k = CARRIER_W'(1512);
    vif.cfg.data_cells_8k = CARRIER_W'(6048);
    vif.in_valid          = 1'b0;
    vif.in_sample         = '0;
    vif.gap               = 1'b0;
    vif.framer_cmd        = '0;
    vif.move_valid        = 1'b0;
    vif.move_samples      = '0;
    vif.sym_ready         = 1'b0;
    vif.buf_req_valid     = 1'b0;
    vif.buf_req           = '0;
    vif.sym_release       = 1'b0;
    vif.cir_start_valid   = 1'b0;
    vif.cir_start         = '0;
    vif.aux_req_valid     = 1'b0;
    vif.aux_req           = '0;
    wait (rst_n === 1'b1);

    // Idle strobes before framing starts
    fork
      strobes.run();
    join_none
    repeat (3 * IDLE_STROBE_PERIOD + 10) @(posedge clk);

    fork
      driver.run();
      reader.run();
      chest.run(cir_runs);
    join_none

    while (!(state.stimulus_done && state.symbols_checked == expected_symbols
             && chest.runs == cir_runs)) begin
      @(posedge clk);
    end
    repeat (3 * IDLE_STROBE_PERIOD + 10) @(posedge clk);

    // Summary and figures
    if (strobes.idle_intervals < 4)
      state.fail($sformatf("only %0d idle strobe intervals seen", strobes.idle_intervals));
    if (state.overruns != scen.hold_window.size())
      state.fail($sformatf("%0d overruns", state.overruns));
    if (state.gap_drops != scen.gap_offset.size())
      state.fail($sformatf("%0d gap drops", state.gap_drops));
    if (state.resets != scen.reset_offset.size() || state.reset_checks != state.resets)
      state.fail($sformatf("%0d resets applied, %0d checked", state.resets, state.reset_checks));
    foreach (engine_cycles[key]) $display("engine cycles %s: %0d", key, engine_cycles[key]);
    if (engine_cycles.exists("8192 forward") && engine_cycles["8192 forward"] > 29_000)
      state.fail("8K transform too slow");
    if (engine_cycles.exists("4096 inverse") && engine_cycles["4096 inverse"] > 12_500)
      state.fail("4096 CIR too slow");
    if (engine_cycles.exists("2048 forward") && engine_cycles["2048 forward"] > 6_300)
      state.fail("2K transform too slow");
    foreach (state.cycles_seen[n]) begin
      $display("sym_cycles %0d (%.1f%% of the 8K guard 1/32 symbol period)", state.cycles_seen[n],
               100.0 * state.cycles_seen[n] / SYMBOL_PERIOD_8K_1_32);
    end
    if (scen.cycle_check) begin
      int unsigned worst;
      worst = 0;
      foreach (state.measured[n]) if (state.measured[n] > worst) worst = state.measured[n];
      $display("cycle use at 8K guard 1/32: worst %0d of %0d cycles (%.1f%%)", worst,
               SYMBOL_PERIOD_8K_1_32, 100.0 * worst / SYMBOL_PERIOD_8K_1_32);
      if (state.measured.size() < expected_symbols)
        state.fail("cycle use not measured for every symbol");
      if (real'(worst) > 0.85 * SYMBOL_PERIOD_8K_1_32) state.fail("cycle use above 85%");
      if (worst < 2 * engine_cycles["8192 forward"])
        state.fail("sym_cycles shorter than the two transforms");
    end
    $display("%s: %0d symbols, %0d CIR transforms checked, %0d overruns, %0d gap drops", name,
             state.symbols_checked, state.cir_checked, state.overruns, state.gap_drops);
    $display("%s: %0d blank records", name, state.blank_records);
    if (state.errors != 0) $fatal(1, "tb_fft %s: %0d failures", name, state.errors);
    $display("tb_fft %s: PASS", name);
    $finish;
  end

endmodule
