// scv_regs unit testbench

// The classes drive the interface through a virtual handle, which Verilator
// does not follow, and the stub arithmetic mixes int and longint on purpose
/* verilator lint_off UNDRIVEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

interface regs_if
  import scv_pkg::*;
(
    input logic clk
);
  logic                                      rst_raw_n;
  logic                                      psel;
  logic                                      penable;
  logic                                      pwrite;
  logic              [  APB_ADDR_W-1:0]      paddr;
  logic              [  APB_DATA_W-1:0]      pwdata;
  logic              [APB_DATA_W/8-1:0]      pstrb;
  logic                                      pready;
  logic              [  APB_DATA_W-1:0]      prdata;
  logic                                      pslverr;

  scv_cfg_t                                  cfg;
  logic                                      rx_enable;
  logic                                      resync;
  logic                                      boundary;
  logic              [             1:0]      busy_modes;
  scv_ctrl_status_t                          ctrl_status;
  scv_events_t                               events;
  logic                                      adc_in_reset;
  logic              [NUM_BRANCHES-1:0]      clip;
  logic              [NUM_BRANCHES-1:0]      agc_saturated;
  logic              [NUM_BRANCHES-1:0][2:0] notch_locked;
  logic              [            31:0]      sym_cycles;
  logic                                      sym_cycles_valid;
  logic                                      sym_delivered;
  scv_mer_result_t                           mer;
  scv_chest_result_t                         chest_result;
  logic                                      tps_pop;
  logic              [  APB_DATA_W-1:0]      tps_word;

  logic                                      tbl_req_valid    [2];
  logic                                      tbl_req_ready    [2];
  scv_tbl_req_t                              tbl_req          [2];
  logic                                      tbl_rsp_valid    [2];
  scv_tbl_rsp_t                              tbl_rsp          [2];

  logic                                      irq;

  // Test hook: bits applied in the cycle in which an APB access completes
  logic              [             7:0]      hook;
  int unsigned                               tps_fill;
  logic                                      preset_stat;
endinterface

package tb_regs_pkg;
  import scv_pkg::*;

  localparam int unsigned OWNER_PS = 0;
  localparam int unsigned OWNER_DI = 1;

  localparam int unsigned HOOK_BOUNDARY = 0;
  localparam int unsigned HOOK_OVERRUN = 1;
  localparam int unsigned HOOK_LOCK = 2;

  typedef struct {
    logic [31:0] rdata;
    bit          error;
    int          waits;
  } apb_result_t;

  // APB4 requester, drives on the falling edge and samples one step later
  class apb_driver;
    virtual regs_if vif;

    function new(virtual regs_if bus);
      vif = bus;
    endfunction

    task automatic idle();
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.hook    = '0;
    endtask

    task automatic access (bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                           logic [3:0] strb, output apb_result_t result,
                           input logic [7:0] hook = 8'h00);
      @(negedge vif.clk);
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = wdata;
      vif.pstrb   = write ? strb : 4'h0;
      @(negedge vif.clk);
      vif.penable  = 1'b1;
      result.waits = 0;
      forever begin
        #1;
        if (vif.pready) break;
        @(negedge vif.clk);
        result.waits++;
        if (result.waits > 200) $fatal(1, "APB access to %05h never completed", addr);
      end
      result.rdata = vif.prdata;
      result.error = vif.pslverr;
      vif.hook = hook;
      @(negedge vif.clk);
      vif.hook = '0;
      idle();
    endtask

    task automatic read(logic [APB_ADDR_W-1:0] addr, output apb_result_t result);
      access (0, addr, '0, 4'h0, result);
    endtask

    task automatic write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, output apb_result_t result,
                         input logic [3:0] strb = 4'hF, input logic [7:0] hook = 8'h00);
      access (1, addr, data, strb, result, hook);
    endtask
  endclass

  // Table owner with its own memory, a random accept delay and a fixed read latency
  class table_owner;
    virtual regs_if vif;
    int unsigned    index;
    int unsigned    max_stall;
    int unsigned    latency;
    logic [15:0]    mem[int unsigned];
    int unsigned    writes;
    int unsigned    reads;
    int unsigned    longest_stall;

    function new(virtual regs_if bus, int unsigned slot);
      vif = bus;
      index = slot;
      this.max_stall = 0;
      this.latency = 2;
      this.writes = 0;
      this.reads = 0;
      this.longest_stall = 0;
    endfunction

    static function int unsigned key(scv_tbl_req_t req);
      return 32'({req.sel, req.region, 16'(req.addr)});
    endfunction

    task automatic run();
      int unsigned        stall_left;
      bit                 waiting;
      int unsigned        stalled;
      logic        [15:0] rsp_queue  [$];
      int                 rsp_due    [$];
      int                 now;
      now = 0;
      waiting = 0;
      stall_left = 0;
      stalled = 0;
      vif.tbl_req_ready[index] = 1'b0;
      vif.tbl_rsp_valid[index] = 1'b0;
      vif.tbl_rsp[index] = '0;
      forever begin
        @(negedge vif.clk);
        now++;
        vif.tbl_req_ready[index] = 1'b0;
        vif.tbl_rsp_valid[index] = 1'b0;
        if (rsp_due.size() > 0 && rsp_due[0] == now) begin
          vif.tbl_rsp_valid[index] = 1'b1;
          vif.tbl_rsp[index].rdata = rsp_queue.pop_front();
          void'(rsp_due.pop_front());
        end
        #1;
        if (vif.tbl_req_valid[index]) begin
          if (!waiting) begin
            waiting = 1;
            stall_left = (max_stall == 0) ? 0 : $urandom_range(max_stall);
            if (max_stall == TBL_WAIT_MAX) stall_left = max_stall;
            stalled = 0;
          end
          if (stall_left == 0) begin
            scv_tbl_req_t req;
            req = vif.tbl_req[index];
            vif.tbl_req_ready[index] = 1'b1;
            waiting = 0;
            if (stalled > longest_stall) longest_stall = stalled;
            if (req.write) begin
              mem[key(req)] = req.wdata;
              writes++;
            end else begin
              reads++;
              rsp_queue.push_back(mem.exists(key(req)) ? mem[key(req)] : 16'h0);
              rsp_due.push_back(now + int'(latency));
            end
          end else begin
            stall_left--;
            stalled++;
          end
        end
      end
    endtask
  endclass

  // Register map as given by the interface specification
  class regs_test;
    virtual regs_if vif;
    apb_driver      apb;
    table_owner     owner           [2];
    int             errors;
    int             checks;
    int             max_table_waits;

    function new(virtual regs_if bus);
      vif = bus;
      apb = new(bus);
      owner[OWNER_PS] = new(bus, OWNER_PS);
      owner[OWNER_DI] = new(bus, OWNER_DI);
      errors = 0;
      checks = 0;
      max_table_waits = 0;
    endfunction

    function automatic void check(bit condition, string what);
      checks++;
      if (!condition) begin
        errors++;
        $display("FAIL %s", what);
      end
    endfunction

    task automatic expect_read(logic [APB_ADDR_W-1:0] addr, logic [31:0] value, string name);
      apb_result_t r;
      apb.read(addr, r);
      check(!r.error && r.rdata == value && r.waits == 0, $sformatf(
            "%s @%05h read %08h err %0d waits %0d, expected %08h",
            name,
            addr,
            r.rdata,
            r.error,
            r.waits,
            value
            ));
    endtask

    task automatic expect_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] value, bit error,
                                string name, input logic [3:0] strb = 4'hF);
      apb_result_t r;
      apb.write(addr, value, r, strb);
      check(r.error == error, $sformatf(
            "%s @%05h write pslverr %0d, expected %0d", name, addr, r.error, error));
    endtask

    task automatic reset_dut(int unsigned cycles);
      @(negedge vif.clk);
      vif.rst_raw_n = 1'b0;
      repeat (cycles) @(negedge vif.clk);
      vif.rst_raw_n = 1'b1;
    endtask

    // Access whose setup phase falls in the cycle after rst_n rises
    task automatic test_first_access();
      apb_result_t r;
      int          low_cycles;
      vif.rst_raw_n = 1'b0;
      repeat (3) @(negedge vif.clk);
      fork
        begin
          vif.rst_raw_n = 1'b1;
          apb.read(18'h000, r);
        end
        begin
          low_cycles = 0;
          repeat (8) begin
            @(posedge vif.clk);
            if (!vif.pready) low_cycles++;
            else break;
          end
        end
      join
      check(r.rdata == 32'h5C0F_0100 && !r.error, $sformatf("first access read %08h", r.rdata));
      check(low_cycles >= 3, $sformatf("pready low for %0d edges after reset", low_cycles));
      check(r.waits >= 1, "first access completed inside the reset window");
      expect_read(18'h004, 32'h0, "CTRL after reset");
    endtask

    task automatic test_reset_values();
      logic [31:0] shadow_reset[11];
      shadow_reset = '{
          32'h1C,
          32'h12,
          32'h5506_4020,
          32'h17A0_05E8,
          32'h36,
          32'h0,
          32'h0,
          32'h8484,
          32'h0400_0000,
          32'h42,
          32'h0054_0CC4
      };
      expect_read(18'h000, 32'h5C0F_0100, "ID");
      expect_read(18'h004, 32'h0, "CTRL");
      expect_read(18'h00C, 32'h0, "IRQ_STATUS");
      expect_read(18'h010, 32'h0, "IRQ_ENABLE");
      expect_read(18'h014, 32'h0, "TPS_FIFO");
      for (int a = 'h020; a <= 'h060; a += 4) begin
        expect_read(18'(a), 32'h0, "status or statistic");
      end
      for (int i = 0; i < 11; i++) begin
        logic [31:0] expected;
        expected = shadow_reset[i];
        if (i == 3)
          expected = {
            3'b0, 13'(CARRIER_W'(expected[28:16])), 3'b0, 13'(CARRIER_W'(expected[12:0]))
          };
        expect_read(18'(32'h100 + 4 * i), expected, "shadow reset");
        expect_read(18'(32'h180 + 4 * i), expected, "active reset");
      end
      check(vif.cfg.mode == MODE_2K && vif.cfg.guard == GUARD_1_4 && vif.cfg.input_zif,
            "cfg port reset value");
      check(vif.cfg.constel == CONST_QAM64 && vif.cfg.soft4 && vif.cfg.agc_target == 8'h40,
            "cfg port demap and front reset value");
      check(
          vif.cfg.agc_shift == 4'd6 && vif.cfg.fi_set == 2'd3 && vif.cfg.starve_timeout == 16'h400,
          "cfg port chest and timing reset value");
      check(vif.cfg.lock_symbols == 4'd2 && vif.cfg.loss_symbols == 4'd4,
            "cfg port lock reset value");
      check(
          vif.cfg.level_target == 12'd3268 && vif.cfg.notch_lock_shift == 4'd4
            && vif.cfg.notch_release_shift == 4'd5,
          "cfg port level and notch reset value");
    endtask

    task automatic test_access_types();
      apb_result_t r;
      logic [17:0] unmapped[14];
      // Read-only registers answer pslverr and keep their value
      expect_write(18'h000, 32'hFFFF_FFFF, 1, "ID write");
      expect_read(18'h000, 32'h5C0F_0100, "ID after write");
      expect_write(18'h008, 32'hFFFF_FFFF, 1, "STATUS write");
      expect_write(18'h014, 32'hFFFF_FFFF, 1, "TPS_FIFO write");
      for (int a = 'h020; a <= 'h038; a += 4) expect_write(18'(a), 32'h1, 1, "RO write");
      expect_write(18'h060, 32'h1, 1, "SPREAD write");
      expect_write(18'h180, 32'h1, 1, "active copy write");
      expect_write(18'h1A4, 32'h1, 1, "active copy write");
      expect_read(18'h180, 32'h1C, "active copy after write");

      // Unmapped and misaligned addresses
      unmapped = '{
          18'h018,
          18'h01C,
          18'h064,
          18'h0FC,
          18'h12C,
          18'h17C,
          18'h1AC,
          18'h200,
          18'h07FFC,
          18'h0A000,
          18'h30000,
          18'h3FFFC,
          18'h005,
          18'h102
      };
      foreach (unmapped[i]) begin
        apb.read(unmapped[i], r);
        check(r.error && r.rdata == 0 && r.waits == 0, $sformatf("unmapped read @%05h", unmapped[i]
              ));
        apb.write(unmapped[i], 32'hFFFF_FFFF, r);
        check(r.error, $sformatf("unmapped write @%05h", unmapped[i]));
      end
      // Region ends
      apb.read(18'(32'h08000 + 4 * CP_LIST_2K), r);
      check(r.error, "read past the 2K CP list");
      apb.read(18'(32'h20000 + 4 * SYM_PERM_2K), r);
      check(r.error, "read past the 2K symbol permutation");
      apb.read(18'(32'h09000 + 4 * 756), r);
      check(r.error, "read past the bit permutations");

      // Read-write registers
      expect_write(18'h010, 32'hFFFF_FFFF, 0, "IRQ_ENABLE write");
      expect_read(18'h010, 32'h1FF, "IRQ_ENABLE readback");
      expect_write(18'h010, 32'h0, 0, "IRQ_ENABLE clear");
      expect_write(18'h11C, 32'hFFFF_1234, 0, "CFG_LOOPS write");
      expect_read(18'h11C, 32'h1234, "CFG_LOOPS readback");
      expect_write(18'h104, 32'hFFFF_FFFF, 0, "CFG_DEMAP write");
      expect_read(18'h104, 32'h1F, "CFG_DEMAP readback");
      expect_write(18'h104, 32'h12, 0, "CFG_DEMAP restore");
      expect_write(18'h11C, 32'h8484, 0, "CFG_LOOPS restore");
      // CFG_FRONT: DC_TRIM in [22:20], BLANK_PRE in [26:24], BLANK_POST in [30:28]
      expect_write(18'h108, 32'hFFF6_4020, 0, "CFG_FRONT write");
      expect_read(18'h108, 32'h7776_4020, "CFG_FRONT readback");
      expect_write(18'h108, 32'h5506_4020, 0, "CFG_FRONT restore");
    endtask

    task automatic test_strobes();
      // CFG_TIMING: TUNER_SETTLE in bytes 0-1, STARVE in bytes 2-3
      expect_write(18'h120, 32'hAABB_CCDD, 0, "CFG_TIMING lane 0", 4'b0001);
      expect_read(18'h120, 32'h0400_00DD, "CFG_TIMING after lane 0");
      expect_write(18'h120, 32'h1122_3344, 0, "CFG_TIMING lanes 2 and 3", 4'b1100);
      expect_read(18'h120, 32'h1122_00DD, "CFG_TIMING after lanes 2 and 3");
      expect_write(18'h120, 32'h5566_7788, 0, "CFG_TIMING lane 1", 4'b0010);
      expect_read(18'h120, 32'h1122_77DD, "CFG_TIMING after lane 1");
      expect_write(18'h120, 32'hFFFF_FFFF, 0, "CFG_TIMING no lanes", 4'b0000);
      expect_read(18'h120, 32'h1122_77DD, "CFG_TIMING after no lanes");
      expect_write(18'h120, 32'h0400_0000, 0, "CFG_TIMING restore");
      // CFG_FRONT: AGC_SHIFT sits in lane 2
      expect_write(18'h108, 32'h000F_FFFF, 0, "CFG_FRONT lane 2", 4'b0100);
      expect_read(18'h108, 32'h550F_4020, "CFG_FRONT after lane 2");
      expect_write(18'h108, 32'h5506_4020, 0, "CFG_FRONT restore");
      // CTRL.ENABLE in lane 0 only
      expect_write(18'h004, 32'h0000_0001, 0, "CTRL without lane 0", 4'b1110);
      expect_read(18'h004, 32'h0, "CTRL after write without lane 0");
      // IRQ_ENABLE bit 8 sits in lane 1
      expect_write(18'h010, 32'h0000_01FF, 0, "IRQ_ENABLE lane 1", 4'b0010);
      expect_read(18'h010, 32'h100, "IRQ_ENABLE after lane 1");
      expect_write(18'h010, 32'h0, 0, "IRQ_ENABLE clear");
    endtask

    task automatic pulse_boundary();
      @(negedge vif.clk);
      vif.boundary = 1'b1;
      @(negedge vif.clk);
      vif.boundary = 1'b0;
    endtask

    task automatic test_commit();
      apb_result_t r;
      scv_cfg_t    previous;
      // Shadow write and commit: nothing changes until the strobe
      previous = vif.cfg;
      expect_write(18'h100, 32'h0000_000B, 0, "CFG_MODE shadow");
      expect_write(18'h104, 32'h0000_0005, 0, "CFG_DEMAP shadow");
      expect_write(18'h004, 32'h0000_0002, 0, "CTRL.COMMIT");
      expect_read(18'h004, 32'h2, "CTRL.COMMIT pending");
      check(vif.cfg == previous, "active copy unchanged before the strobe");
      expect_read(18'h180, 32'h1C, "active CFG_MODE before the strobe");
      // A shadow write while pending joins the commit
      expect_write(18'h124, 32'h0000_0033, 0, "CFG_LOCK shadow while pending");
      repeat (5) @(negedge vif.clk);
      check(vif.cfg == previous, "active copy unchanged without a strobe");
      @(negedge vif.clk);
      vif.boundary = 1'b1;
      #1;
      check(vif.cfg == previous, "active copy unchanged in the strobe cycle");
      @(negedge vif.clk);
      vif.boundary = 1'b0;
      check(vif.cfg.blind && vif.cfg.mode == MODE_8K && vif.cfg.guard == GUARD_1_8,
            "CFG_MODE applied after the strobe");
      check(vif.cfg.constel == CONST_QAM16 && vif.cfg.alpha == ALPHA_1 && !vif.cfg.soft4,
            "CFG_DEMAP applied after the strobe");
      check(vif.cfg.lock_symbols == 4'd3 && vif.cfg.loss_symbols == 4'd3,
            "shadow write made while pending applied");
      expect_read(18'h004, 32'h0, "CTRL.COMMIT cleared");
      expect_read(18'h180, 32'h0B, "active CFG_MODE after the strobe");
      expect_read(18'h008, 32'h400, "STATUS commit pending clear");

      // Writing 0 to COMMIT has no effect
      expect_write(18'h004, 32'h0, 0, "CTRL write 0");
      expect_read(18'h004, 32'h0, "CTRL after write 0");

      // Commit in the strobe cycle applies at the next strobe
      expect_write(18'h100, 32'h0000_001C, 0, "CFG_MODE shadow restore");
      previous = vif.cfg;
      apb.write(18'h004, 32'h2, r, 4'hF, 8'(1 << HOOK_BOUNDARY));
      check(!r.error, "commit with strobe accepted");
      check(vif.cfg == previous, "commit in the strobe cycle not applied at that strobe");
      expect_read(18'h004, 32'h2, "commit in the strobe cycle still pending");
      expect_read(18'h008, 32'h600, "STATUS commit pending");
      pulse_boundary();
      check(vif.cfg.mode == MODE_2K && vif.cfg.guard == GUARD_1_4 && !vif.cfg.blind,
            "commit applied at the following strobe");
      expect_read(18'h004, 32'h0, "CTRL.COMMIT cleared after the following strobe");

      // A shadow write in the strobe cycle joins the pending commit
      expect_write(18'h004, 32'h2, 0, "commit before a late shadow write");
      apb.write(18'h118, 32'h0000_0ABC, r, 4'hF, 8'(1 << HOOK_BOUNDARY));
      check(vif.cfg.spread_thr2 == 12'hABC, "shadow write in the strobe cycle applied with it");
      expect_read(18'h004, 32'h0, "commit consumed by that strobe");
      expect_write(18'h118, 32'h0, 0, "CFG_SPREAD2 restore");
      expect_write(18'h004, 32'h2, 0, "commit restore");
      pulse_boundary();

      // Level and notch fields, unused bits read as zero
      expect_write(18'h128, 32'hFF33_F5A0, 0, "CFG_R2C shadow");
      expect_read(18'h128, 32'h0033_05A0, "CFG_R2C shadow, unused bits clear");
      expect_read(18'h1A8, 32'h0054_0CC4, "active CFG_R2C before the strobe");
      expect_write(18'h004, 32'h2, 0, "commit CFG_R2C");
      pulse_boundary();
      check(
          vif.cfg.level_target == 12'h5A0 && vif.cfg.notch_lock_shift == 4'd3
            && vif.cfg.notch_release_shift == 4'd3,
          "CFG_R2C applied after the strobe");
      expect_write(18'h128, 32'h0054_0CC4, 0, "CFG_R2C restore");

      // Blanker run counts
      expect_write(18'h108, 32'h2706_4020, 0, "CFG_FRONT run counts shadow");
      expect_read(18'h188, 32'h5506_4020, "active CFG_FRONT before the strobe");
      check(vif.cfg.blank_pre == 3'd5 && vif.cfg.blank_post == 3'd5,
            "run counts unchanged before the strobe");
      expect_write(18'h004, 32'h2, 0, "commit CFG_FRONT");
      pulse_boundary();
      check(vif.cfg.blank_pre == 3'd7 && vif.cfg.blank_post == 3'd2,
            "run counts applied after the strobe");
      expect_read(18'h188, 32'h2706_4020, "active CFG_FRONT after the strobe");
      expect_write(18'h108, 32'h5506_4020, 0, "CFG_FRONT restore");

      // Restore demap and lock words
      expect_write(18'h104, 32'h12, 0, "CFG_DEMAP restore");
      expect_write(18'h124, 32'h42, 0, "CFG_LOCK restore");
      expect_write(18'h004, 32'h2, 0, "commit restore");
      pulse_boundary();
      check(vif.cfg.constel == CONST_QAM64 && vif.cfg.lock_symbols == 4'd2, "restored");
    endtask

    task automatic test_enable_resync();
      bit saw_low;
      int saw_pulse = 0;
      expect_write(18'h004, 32'h1, 0, "CTRL.ENABLE");
      check(vif.rx_enable, "rx_enable follows ENABLE");
      expect_read(18'h004, 32'h1, "CTRL readback");
      saw_low = 0;
      fork
        expect_write(18'h004, 32'h5, 0, "CTRL.RESYNC");
        repeat (6) begin
          @(posedge vif.clk);
          if (!vif.rx_enable) saw_low = 1;
          if (vif.resync) saw_pulse++;
        end
      join
      check(!saw_low, "RESYNC keeps rx_enable");
      check(saw_pulse == 1, "RESYNC gives one resync pulse");
      check(vif.rx_enable, "rx_enable back after RESYNC");
      expect_read(18'h004, 32'h1, "RESYNC reads 0");
      expect_write(18'h004, 32'h0, 0, "CTRL disable");
      check(!vif.rx_enable, "rx_enable off");
    endtask

    task automatic pulse_events(scv_events_t ev, logic [NUM_BRANCHES-1:0] clips, bit delivered,
                                int unsigned count);
      repeat (count) begin
        @(negedge vif.clk);
        vif.events = ev;
        vif.clip = clips;
        vif.sym_delivered = delivered;
        @(negedge vif.clk);
        vif.events = '0;
        vif.clip = '0;
        vif.sym_delivered = 1'b0;
      end
    endtask

    task automatic test_statistics();
      scv_events_t ev;
      ev = '0;
      ev.overrun = 1;
      pulse_events(ev, 2'b00, 0, 3);
      ev = '0;
      ev.outbuf_drop = 1;
      ev.cell_count = 1;
      pulse_events(ev, 2'b01, 1, 2);
      ev = '0;
      ev.mon_drop = 1;
      ev.gap = 1;
      pulse_events(ev, 2'b10, 0, 5);
      expect_read(18'h040, 2, "CLIP0");
      expect_read(18'h044, 5, "CLIP1");
      expect_read(18'h048, 3, "OVERRUNS");
      expect_read(18'h04C, 2, "OUTBUF_DROPS");
      expect_read(18'h050, 2, "CELL_ERRORS");
      expect_read(18'h054, 5, "MON_DROPS");
      expect_read(18'h058, 2, "DELIVERED");
      expect_read(18'h05C, 5, "GAPS");
      // Counters saturate; the count is preset through the hook because 2^32
      // events would take too long
`ifndef SCV_GATE_LEVEL
      vif.preset_stat = 1'b1;
      @(negedge vif.clk);
      vif.preset_stat = 1'b0;
      ev = '0;
      ev.overrun = 1;
      pulse_events(ev, 2'b00, 0, 3);
      expect_read(18'h048, 32'hFFFF_FFFF, "OVERRUNS saturates");
`else
      $display("regs: counter saturation not checked, the preset hook needs the RTL");
`endif
      // Any write clears, without pslverr, whatever the data or strobes
      expect_write(18'h048, 32'h1234_5678, 0, "OVERRUNS clear");
      expect_write(18'h05C, 32'h0, 0, "GAPS clear", 4'b0000);
      expect_read(18'h048, 0, "OVERRUNS after clear");
      expect_read(18'h05C, 0, "GAPS after clear");
      expect_read(18'h054, 5, "MON_DROPS untouched");
      // CYCLES and CYCLES_MAX
      @(negedge vif.clk);
      vif.sym_cycles = 32'd1000;
      vif.sym_cycles_valid = 1'b1;
      @(negedge vif.clk);
      vif.sym_cycles = 32'd400;
      @(negedge vif.clk);
      vif.sym_cycles_valid = 1'b0;
      expect_read(18'h038, 400, "CYCLES");
      expect_read(18'h03C, 1000, "CYCLES_MAX");
      expect_write(18'h03C, 0, 0, "CYCLES_MAX clear");
      // The reading held from before the clear does not count again
      repeat (20) @(negedge vif.clk);
      expect_read(18'h03C, 0, "CYCLES_MAX after clear, no new reading");
      vif.sym_cycles = 32'd300;
      vif.sym_cycles_valid = 1'b1;
      @(negedge vif.clk);
      vif.sym_cycles_valid = 1'b0;
      expect_read(18'h03C, 300, "CYCLES_MAX after clear");
      vif.sym_cycles = 32'd700;
      @(negedge vif.clk);
      expect_read(18'h03C, 300, "CYCLES_MAX holds without a new reading");
      // MER and SPREAD hold the last valid result
      @(negedge vif.clk);
      vif.mer.valid = 1;
      vif.mer.mer_db = 16'd345;
      vif.mer.count = 16'd77;
      vif.chest_result.valid = 1;
      vif.chest_result.spread = 12'd123;
      vif.chest_result.fi_set = 2'd2;
      @(negedge vif.clk);
      vif.mer = '0;
      vif.chest_result = '0;
      expect_read(18'h030, 345, "MER");
      expect_read(18'h034, 77, "MER_SYMBOL");
      expect_read(18'h060, 32'h207B, "SPREAD");
      // Sequencer values
      vif.ctrl_status.freq = -24'sd5;
      vif.ctrl_status.rate_offset = -32'sd9;
      vif.ctrl_status.int_offset = -9'sd64;
      vif.ctrl_status.acq_symbols = 8'd11;
      vif.ctrl_status.attempts = 2'd2;
      vif.ctrl_status.relocks = 16'd3;
      expect_read(18'h020, 32'hFFFF_FFFB, "FREQ");
      expect_read(18'h024, 32'hFFFF_FFF7, "RATE");
      expect_read(18'h028, 32'hFFFF_FFC0, "INT_OFFSET");
      expect_read(18'h02C, 32'h0003_020B, "ACQ");
    endtask

    task automatic test_status();
      vif.ctrl_status.state = SEQ_TRACK;
      vif.ctrl_status.locked = 1;
      vif.ctrl_status.mode = MODE_8K;
      vif.ctrl_status.guard = GUARD_1_16;
      vif.ctrl_status.tps_empty = 1;
      vif.adc_in_reset = 1;
      vif.agc_saturated = 2'b10;
      vif.notch_locked[0] = 3'b101;
      vif.notch_locked[1] = 3'b011;
      expect_read(18'h008, 32'h0007_6D77, "STATUS fields");
      vif.busy_modes = 2'b01;
      expect_read(18'h008, 32'h0007_6977, "STATUS with a symbol in flight");
      vif.busy_modes = 2'b00;
      vif.adc_in_reset = 0;
      vif.agc_saturated = '0;
      vif.notch_locked = '0;
      vif.ctrl_status.tps_empty = 0;
      vif.ctrl_status = '0;
      vif.ctrl_status.state = SEQ_IDLE;
    endtask

    task automatic test_irq();
      apb_result_t r;
      scv_events_t ev;
      // Lock and loss from the status edges
      vif.ctrl_status.locked = 0;
      repeat (2) @(negedge vif.clk);
      expect_write(18'h00C, 32'hFF, 0, "IRQ_STATUS clear all");
      expect_read(18'h00C, 32'h0, "IRQ_STATUS clear");
      @(negedge vif.clk);
      vif.ctrl_status.locked = 1;
      repeat (2) @(negedge vif.clk);
      expect_read(18'h00C, 32'h1, "LOCK set");
      check(!vif.irq, "irq low while masked");
      expect_write(18'h010, 32'h1, 0, "enable LOCK");
      @(negedge vif.clk);
      check(vif.irq, "irq high for an enabled bit");
      vif.ctrl_status.locked = 0;
      repeat (2) @(negedge vif.clk);
      expect_read(18'h00C, 32'h3, "LOSS set");
      expect_write(18'h00C, 32'h1, 0, "clear LOCK");
      @(negedge vif.clk);
      check(!vif.irq, "irq low after clear");
      expect_read(18'h00C, 32'h2, "LOSS still set");
      // W1C without lane 0 clears nothing
      expect_write(18'h00C, 32'hFF, 0, "clear without lane 0", 4'b1110);
      expect_read(18'h00C, 32'h2, "LOSS kept without lane 0");
      // Set wins over a clear in the same cycle
      ev = '0;
      ev.overrun = 1;
      pulse_events(ev, '0, 0, 1);
      expect_read(18'h00C, 32'h6, "OVERRUN set");
      apb.write(18'h00C, 32'h4, r, 4'hF, 8'(1 << HOOK_OVERRUN));
      expect_read(18'h00C, 32'h6, "OVERRUN set wins over clear");
      expect_write(18'h00C, 32'h4, 0, "clear OVERRUN");
      expect_read(18'h00C, 32'h2, "OVERRUN cleared");
      // The hook pulses the lock status, so LOSS comes back on its falling edge
      apb.write(18'h00C, 32'h3, r, 4'hF, 8'(1 << HOOK_LOCK));
      expect_read(18'h00C, 32'h3, "LOCK set wins over its clear");
      // Every event bit
      ev = '0;
      ev.gap = 1;
      ev.cell_count = 1;
      ev.outbuf_drop = 1;
      ev.mon_drop = 1;
      ev.tps_overflow = 1;
      pulse_events(ev, '0, 0, 1);
      expect_read(18'h00C, 32'hFB, "event bits");
      // TPS_AVAIL is a level and ignores writes
      vif.events.tps_avail = 1;
      expect_read(18'h00C, 32'h1FB, "TPS_AVAIL");
      expect_write(18'h00C, 32'h1FF, 0, "clear everything");
      expect_read(18'h00C, 32'h100, "TPS_AVAIL stays");
      expect_write(18'h010, 32'h100, 0, "enable TPS_AVAIL");
      @(negedge vif.clk);
      check(vif.irq, "irq from TPS_AVAIL");
      vif.events.tps_avail = 0;
      repeat (2) @(negedge vif.clk);
      check(!vif.irq, "irq follows TPS_AVAIL");
      expect_write(18'h010, 32'h0, 0, "IRQ_ENABLE clear");
    endtask

    task automatic test_tps_fifo();
      apb_result_t r;
      // The stub FIFO holds three words and pops on tps_pop
      vif.tps_fill = 3;
      for (int i = 0; i < 3; i++) begin
        apb.read(18'h014, r);
        check(r.rdata == (32'h8000_0000 | 32'(i * 2 + 1)), $sformatf("TPS word %0d %08h", i, r.rdata
              ));
      end
      apb.read(18'h014, r);
      check(r.rdata == 0 && !r.error, "empty TPS FIFO reads 0");
    endtask

    task automatic table_write(logic [17:0] addr, logic [15:0] data, bit expect_error, string name,
                               input logic [3:0] strb = 4'hF);
      apb_result_t r;
      apb.write(addr, 32'(data), r, strb);
      check(r.error == expect_error, $sformatf(
            "%s @%05h pslverr %0d, expected %0d", name, addr, r.error, expect_error));
      if (r.waits > max_table_waits) max_table_waits = r.waits;
      check(r.waits <= 16, $sformatf("%s took %0d wait cycles", name, r.waits));
    endtask

    task automatic table_read(logic [17:0] addr, logic [15:0] data, string name);
      apb_result_t r;
      apb.read(addr, r);
      check(!r.error && r.rdata == 32'(data), $sformatf(
            "%s @%05h read %08h err %0d, expected %04h", name, addr, r.rdata, r.error, data));
      if (r.waits > max_table_waits) max_table_waits = r.waits;
      check(r.waits <= 16, $sformatf("%s took %0d wait cycles", name, r.waits));
    endtask

    task automatic test_tables();
      logic [17:0] addrs[7];
      int unsigned before_ps;
      int unsigned before_di;
      addrs = '{18'h08000, 18'h08400, 18'h09000, 18'h10000, 18'h18000, 18'h20000, 18'h28000};
      // Routing and data, disabled and idle
      expect_read(18'h008, 32'h400, "TABLES_FREE while disabled and idle");
      foreach (addrs[i]) begin
        table_write(addrs[i] + 4, 16'(16'h1000 + i), 0, "table write");
        table_read(addrs[i] + 4, 16'(16'h1000 + i), "table read");
      end
      check(owner[OWNER_PS].writes == 4 && owner[OWNER_DI].writes == 3, $sformatf(
            "table writes routed %0d/%0d", owner[OWNER_PS].writes, owner[OWNER_DI].writes));
      // Owner keys: postsync CMAP 8K entry 1
      check(owner[OWNER_PS].mem.exists(32'({TBL_CMAP, MODE_8K, 16'd1})), "CMAP 8K key");
      check(owner[OWNER_DI].mem.exists(32'({TBL_BITPERM, MODE_2K, 16'd1})), "bit permutation key");

      // Writes without all strobes are refused
      before_ps = owner[OWNER_PS].writes;
      table_write(18'h10008, 16'h55, 1, "table write with three strobes", 4'b0111);
      check(owner[OWNER_PS].writes == before_ps, "partial-strobe write did not reach the table");

      // Stalling owners: the bound of 16 cycles holds
      owner[OWNER_PS].max_stall = TBL_WAIT_MAX;
      owner[OWNER_DI].max_stall = TBL_WAIT_MAX;
      owner[OWNER_PS].latency   = 4;
      owner[OWNER_DI].latency   = 4;
      foreach (addrs[i]) begin
        table_write(addrs[i] + 8, 16'(16'h2000 + i), 0, "stalled table write");
        table_read(addrs[i] + 8, 16'(16'h2000 + i), "stalled table read");
      end
      check(owner[OWNER_PS].longest_stall == TBL_WAIT_MAX, "owner stalled the full wait");
      owner[OWNER_PS].max_stall = 5;
      owner[OWNER_DI].max_stall = 5;
      owner[OWNER_PS].latency   = 1;
      owner[OWNER_DI].latency   = 3;
      for (int n = 0; n < 40; n++) begin
        int i;
        i = $urandom_range(6);
        table_write(addrs[i] + 12, 16'(n), 0, "random stall write");
        table_read(addrs[i] + 12, 16'(n), "random stall read");
      end

      // Protection while enabled with 2K configured
      expect_write(18'h004, 32'h1, 0, "enable");
      before_ps = owner[OWNER_PS].writes;
      before_di = owner[OWNER_DI].writes;
      table_write(18'h10004, 16'hDEAD, 1, "2K map while enabled in 2K");
      table_write(18'h08000, 16'hDEAD, 1, "2K CP list while enabled in 2K");
      table_write(18'h20000, 16'hDEAD, 1, "2K permutation while enabled in 2K");
      table_write(18'h09000, 16'hDEAD, 1, "bit permutation while enabled");
      check(owner[OWNER_PS].writes == before_ps && owner[OWNER_DI].writes == before_di,
            "refused writes did not reach the tables");
      table_read(18'h10004, 16'h1003, "refused write left the map");
      table_read(18'h09004, 16'h1002, "refused write left the bit permutation");
      table_write(18'h18004, 16'h8001, 0, "8K map while enabled in 2K");
      table_write(18'h28004, 16'h8002, 0, "8K permutation while enabled in 2K");
      expect_read(18'h008, 32'h0, "TABLES_FREE clear while enabled");

      // Blind configuration protects both regions
      expect_write(18'h100, 32'h1D, 0, "blind shadow");
      expect_write(18'h004, 32'h3, 0, "commit");
      pulse_boundary();
      table_write(18'h18004, 16'hDEAD, 1, "8K map while blind");
      table_write(18'h10004, 16'hDEAD, 1, "2K map while blind");
      table_write(18'h08400, 16'hDEAD, 1, "8K CP list while blind");
      table_read(18'h18004, 16'h8001, "reads stay allowed");

      // Disabled with an 8K symbol in flight: only the 8K regions and the bit
      // permutations are refused
      expect_write(18'h004, 32'h0, 0, "disable");
      vif.busy_modes = 2'b10;
      expect_read(18'h008, 32'h0, "TABLES_FREE clear with a symbol in flight");
      table_write(18'h18004, 16'hDEAD, 1, "8K map with an 8K symbol in flight");
      table_write(18'h28004, 16'hDEAD, 1, "8K permutation with an 8K symbol in flight");
      table_write(18'h09000, 16'hDEAD, 1, "bit permutation with a symbol in flight");
      table_write(18'h10004, 16'h2222, 0, "2K map with an 8K symbol in flight");
      table_read(18'h28004, 16'h8002, "8K permutation unchanged");
      vif.busy_modes = 2'b00;
      expect_read(18'h008, 32'h400, "TABLES_FREE again");
      table_write(18'h09000, 16'h3333, 0, "bit permutation when free");
      table_read(18'h09000, 16'h3333, "bit permutation written");

      // Restore the configuration
      expect_write(18'h100, 32'h1C, 0, "shadow restore");
      expect_write(18'h004, 32'h2, 0, "commit");
      pulse_boundary();
    endtask

    task automatic test_reset_mid_table();
      apb_result_t r;
      // A processing reset during a stalled table read: the block restarts clean
      owner[OWNER_PS].max_stall = TBL_WAIT_MAX;
      fork
        begin
          apb.read(18'h10004, r);
        end
        begin
          repeat (5) @(negedge vif.clk);
          vif.rst_raw_n = 1'b0;
          repeat (2) @(negedge vif.clk);
          vif.rst_raw_n = 1'b1;
        end
      join
      check(!r.error, "read across a reset completes");
      repeat (4) @(negedge vif.clk);
      owner[OWNER_PS].max_stall = 0;
      expect_read(18'h004, 32'h0, "CTRL after reset in mid-access");
      table_read(18'h10004, 16'h2222, "tables survive a reset");
    endtask

    task automatic run();
      fork
        owner[OWNER_PS].run();
        owner[OWNER_DI].run();
      join_none
      apb.idle();
      test_first_access();
      test_reset_values();
      test_access_types();
      test_strobes();
      test_commit();
      test_enable_resync();
      test_statistics();
      test_status();
      test_irq();
      test_tps_fifo();
      test_tables();
      test_reset_mid_table();
    endtask
  endclass
endpackage

module tb_regs;
  import scv_pkg::*;
  import tb_regs_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 200_000;

  logic            clk;
  logic            harness_rst_n;
  longint unsigned cycle;

  // The test classes drive their own resets through rst_raw_n on top of the
  // harness's power-on reset
  scv_tb_harness #(
      .HALF_PERIOD     (5),
      .WATCHDOG_DEFAULT(WATCHDOG_CYCLES)
  ) u_harness (
      .clk  (clk),
      .rst_n(harness_rst_n),
      .cycle(cycle)
  );

  regs_if vif (.clk(clk));

  logic rst_n;

  scv_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (harness_rst_n && vif.rst_raw_n),
      .rst_out_n(rst_n)
  );

  scv_events_t events;
  logic        boundary;

  always_comb begin
    events = vif.events;
    if (vif.hook[HOOK_OVERRUN]) events.overrun = 1'b1;
    boundary = vif.boundary || vif.hook[HOOK_BOUNDARY];
  end

  scv_ctrl_status_t ctrl_status;

  always_comb begin
    ctrl_status = vif.ctrl_status;
    if (vif.hook[HOOK_LOCK]) ctrl_status.locked = 1'b1;
  end

  // TPS FIFO stub: three words, popped by tps_pop
  int unsigned tps_head;
  initial tps_head = 0;
  always @(posedge clk) begin
    if (vif.tps_pop) tps_head <= tps_head + 1;
  end
  assign vif.tps_word = (tps_head < vif.tps_fill) ? (32'h8000_0000 | 32'(tps_head * 2 + 1)) : 32'h0;

  scv_regs #(
      .tbl_req_t(scv_tbl_req_t),
      .tbl_rsp_t(scv_tbl_rsp_t)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (vif.psel),
      .penable         (vif.penable),
      .pwrite          (vif.pwrite),
      .paddr           (vif.paddr),
      .pwdata          (vif.pwdata),
      .pstrb           (vif.pstrb),
      .pprot           (3'b000),
      .pready          (vif.pready),
      .prdata          (vif.prdata),
      .pslverr         (vif.pslverr),
      .cfg             (vif.cfg),
      .rx_enable       (vif.rx_enable),
      .resync          (vif.resync),
      .boundary        (boundary),
      .busy_modes      (vif.busy_modes),
      .ctrl_status     (ctrl_status),
      .events          (events),
      .adc_in_reset    (vif.adc_in_reset),
      .clip            (vif.clip),
      .agc_saturated   (vif.agc_saturated),
      .notch_locked    (vif.notch_locked),
      .sym_cycles      (vif.sym_cycles),
      .sym_cycles_valid(vif.sym_cycles_valid),
      .sym_delivered   (vif.sym_delivered),
      .mer             (vif.mer),
      .chest_result    (vif.chest_result),
      .tps_pop         (vif.tps_pop),
      .tps_word        (vif.tps_word),
      .ps_tbl_req_valid(vif.tbl_req_valid[OWNER_PS]),
      .ps_tbl_req_ready(vif.tbl_req_ready[OWNER_PS]),
      .ps_tbl_req      (vif.tbl_req[OWNER_PS]),
      .ps_tbl_rsp_valid(vif.tbl_rsp_valid[OWNER_PS]),
      .ps_tbl_rsp      (vif.tbl_rsp[OWNER_PS]),
      .di_tbl_req_valid(vif.tbl_req_valid[OWNER_DI]),
      .di_tbl_req_ready(vif.tbl_req_ready[OWNER_DI]),
      .di_tbl_req      (vif.tbl_req[OWNER_DI]),
      .di_tbl_rsp_valid(vif.tbl_rsp_valid[OWNER_DI]),
      .di_tbl_rsp      (vif.tbl_rsp[OWNER_DI]),
      .irq             (vif.irq)
  );

  // Preset of the overrun counter near saturation
`ifndef SCV_GATE_LEVEL
  always @(posedge clk) begin
    if (vif.preset_stat) begin
      force dut.u_stats.stat_q[3] = 32'hFFFF_FFFD;
    end else begin
      release dut.u_stats.stat_q[3];
    end
  end
`endif

  regs_test test;

  initial begin
    vif.rst_raw_n = 1'b1;
    #1 vif.rst_raw_n = 1'b0;
    vif.boundary = 1'b0;
    vif.busy_modes = 2'b00;
    vif.ctrl_status = '0;
    vif.ctrl_status.state = SEQ_IDLE;
    vif.events = '0;
    vif.adc_in_reset = 1'b0;
    vif.clip = '0;
    vif.agc_saturated = '0;
    vif.notch_locked = '0;
    vif.sym_cycles = '0;
    vif.sym_cycles_valid = 1'b0;
    vif.sym_delivered = 1'b0;
    vif.mer = '0;
    vif.chest_result = '0;
    vif.hook = '0;
    vif.tps_fill = 0;
    vif.preset_stat = 1'b0;
    wait (harness_rst_n);
    test = new(vif);
    test.run();
    $display("regs: %0d checks, %0d failures, longest table access %0d wait cycles", test.checks,
             test.errors, test.max_table_waits);
    if (test.errors != 0) $fatal(1, "regs: FAILED");
    $display("regs: PASSED");
    $finish;
  end
endmodule
