// Class-based testbench of the scv_demod top level

`timescale 1ps / 1ps

// Constructor arguments share member names, delays are computed at run time and
// the bench mixes int arithmetic with bit fields on purpose.
/* verilator lint_off VARHIDDEN */
/* verilator lint_off ZERODLY */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNDRIVEN */

package scv_tb_pkg;
  import scv_pkg::NCO_W;

  timeunit 1ps;
  timeprecision 1ps;

  // Firmware side of the bench, in dv/tb/fw.c
  import "DPI-C" function int unsigned fw_reg(input string name);
  import "DPI-C" function int unsigned fw_field(input string name, input int unsigned word);
  import "DPI-C" function real fw_wall_seconds();
  import "DPI-C" function int unsigned fw_id_value();
  import "DPI-C" function int unsigned fw_table_addr(input string sel, input string region,
                                                     input int index);

  // Firmware routines that post APB operations through tb_apb_post
  import "DPI-C" context function int fw_load_tables(input string path, input int verify_stride);
  import "DPI-C" context function int fw_verify_tables(input string path, input int stride);
  import "DPI-C" context function int fw_configure(input string path);
  import "DPI-C" context function int fw_check_active(input string path);
  import "DPI-C" context function void fw_commit();
  import "DPI-C" context function int fw_commit_fields(input string path, input int mode,
                                                       input int guard, input int constel,
                                                       input int alpha);
  import "DPI-C" context function void fw_enable(input int unsigned irq_mask);
  import "DPI-C" context function void fw_disable();
  import "DPI-C" context function void fw_read_final();
  import "DPI-C" context function void fw_check_reset_values();
  import "DPI-C" context function void fw_check_core_reset_values();
  import "DPI-C" context function void fw_check_strobes();
  import "DPI-C" context function void fw_check_unmapped();
  import "DPI-C" context function void fw_check_read_only();
  import "DPI-C" context function void fw_check_statistics_clear();
  import "DPI-C" context function void fw_check_shadow_only(input int unsigned demap);
  import "DPI-C" context function void fw_check_active_demap(input int unsigned demap);
  import "DPI-C" context function void fw_check_tables_free(input int region_8k, input int index);
  import "DPI-C" context function void fw_check_tables_enabled(input int index);
  import "DPI-C" context function void fw_check_tables_blind(input int index);
  import "DPI-C" context function void fw_check_tables_kept();
  import "DPI-C" context function void fw_check_tps_empty();
  import "DPI-C" context function void fw_set_mode(input int blind, input int mode, input int guard);
  import "DPI-C" context function void fw_check_irq(input int unsigned status_expect,
                                                     input int unsigned status_mask);
  import "DPI-C" context function void fw_clear_irq(input int unsigned bits);
  import "DPI-C" context function void fw_set_irq_enable(input int unsigned bits);

  localparam int CLK_PERIOD    = 2378;
  localparam int CLK_PER_ADC   = 23;
  localparam int ADC_PERIOD    = CLK_PER_ADC * CLK_PERIOD;
  localparam int CLK_PER_T     = 46;
  localparam int ADC_OFFSET    = 517;
  localparam int APB_READY_MAX = 16;
  localparam int RESET_WINDOW  = 3;

  int unsigned error_count;

  function automatic void fail(string where, string what);
    error_count++;
    $display("%0t ERROR %s: %s", $time, where, what);
    if (error_count >= 20) $fatal(1, "too many errors");
  endfunction

  // Samples of one OFDM symbol period in a mode and guard
  function automatic int unsigned symbol_samples(int mode, int guard);
    int unsigned fft_size = (mode != 0) ? 8192 : 2048;
    return fft_size + (fft_size >> (5 - guard));
  endfunction

  function automatic int unsigned symbol_cycles(int mode, int guard);
    return symbol_samples(mode, guard) * CLK_PER_T;
  endfunction

  function automatic int unsigned active_carriers(int mode);
    return (mode != 0) ? 6817 : 1705;
  endfunction

  // Two's complement field to int, written out because a signed cast of a
  // part-select has been seen to zero-extend
  function automatic int signed_field(int unsigned word, int lsb, int width);
    int unsigned value = (word >> lsb) & ((1 << width) - 1);
    return (value >= (1 << (width - 1))) ? int'(value) - (1 << width) : int'(value);
  endfunction

  // Seeded xorshift64* generator, far cheaper than randomize()
  class scv_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : 32'(next() >> 32) % limit;
    endfunction

    function bit percent(int unsigned pct);
      return below(100) < pct;
    endfunction
  endclass

  // KEY VALUE text files of a case
  class scv_keyval;
    string        path;
    int           value[string];

    function new(string path);
      int    fd;
      int    count;
      string key;
      int    number;
      string line;
      this.path = path;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail("case", $sformatf("cannot open %s", path));
        return;
      end
      while ($fgets(line, fd) > 0) begin
        if (line.len() < 2 || line[0] == "#") continue;
        count = $sscanf(line, "%s %d", key, number);
        if (count == 2) value[key] = number;
      end
      $fclose(fd);
    endfunction

    function int get(string key);
      if (!value.exists(key)) begin
        fail("case", $sformatf("%s has no %s", path, key));
        return 0;
      end
      return value[key];
    endfunction

    function int get_or(string key, int fallback);
      return value.exists(key) ? value[key] : fallback;
    endfunction
  endclass

  // One symbol configuration, as far as the port structure depends on it
  class scv_symbol_format;
    int mode;
    int guard;
    int blind;
    int constel;
    int alpha;
    int soft4;
    int data_cells[2];

    function int bits_per_cell();
      return 2 * (constel + 1);
    endfunction

    function int hp_beats(int m);
      return (alpha != 0) ? data_cells[m] : data_cells[m] * bits_per_cell() / 2;
    endfunction

    function int lp_beats(int m);
      return (alpha != 0) ? data_cells[m] * (bits_per_cell() - 2) / 2 : 0;
    endfunction

    function string describe();
      return $sformatf("mode %0d guard %0d blind %0d constel %0d alpha %0d soft4 %0d cells %0d/%0d",
                       mode, guard, blind, constel, alpha, soft4, data_cells[0], data_cells[1]);
    endfunction
  endclass

  // Tuner and ADC model, with the law of the reference model: gain in dB is
  // linear in the gain word (1/32 dB per LSB around 2048), the AFC word moves
  // the spectrum down in r2c NCO units from the next sample on, and low-IF
  // input is moved up to fs/4 and put on I alone.
  class scv_tuner;
    real             gain_db_per_lsb = 1.0 / 32.0;
    int              gain_centre     = 2048;
    bit              zero_if;
    longint unsigned phase;
    longint unsigned sample;

    function new(bit zero_if);
      this.zero_if = zero_if;
      phase        = 0;
      sample       = 0;
    endfunction

    static function int quantize(real value);
      real rounded = $floor(value + 0.5);
      if (rounded > 2047.0) return 2047;
      if (rounded < -2048.0) return -2048;
      return $rtoi(rounded);
    endfunction

    // One sample of both branches
    function void apply(input int re[2], input int im[2], input int unsigned agc[2],
                        input int afc, output int adc_i[2], output int adc_q[2]);
      real angle;
      real rot_re;
      real rot_im;
      real gain;
      real out_re;
      real out_im;
      angle  = -2.0 * 3.14159265358979323846 * real'(phase) / 16777216.0;
      rot_re = $cos(angle);
      rot_im = $sin(angle);
      for (int b = 0; b < 2; b++) begin
        gain   = 10.0 ** ((real'(int'(agc[b]) - gain_centre) * gain_db_per_lsb) / 20.0);
        out_re = gain * (real'(re[b]) * rot_re - real'(im[b]) * rot_im);
        out_im = gain * (real'(re[b]) * rot_im + real'(im[b]) * rot_re);
        if (zero_if) begin
          adc_i[b] = quantize(out_re);
          adc_q[b] = quantize(out_im);
        end else begin
          case (sample % 4)
            0: adc_i[b] = quantize($sqrt(2.0) * out_re);
            1: adc_i[b] = quantize(-$sqrt(2.0) * out_im);
            2: adc_i[b] = quantize(-$sqrt(2.0) * out_re);
            default: adc_i[b] = quantize($sqrt(2.0) * out_im);
          endcase
          adc_q[b] = 0;
        end
      end
      phase = (phase + longint'(afc)) & 64'hFF_FFFF;
      sample++;
    endfunction
  endclass

  // ADC driver: plays rf.txt through the tuner once started
  class scv_adc_driver;
    virtual scv_adc_if vif;
    scv_tuner          tuner;
    int                rf_fd;
    int                log_fd;
    longint            index;
    longint            total;
    bit                playing;
    bit                done;
    int                edge_offset;
    int                afc_settle;
    int                afc_requested;
    int                afc_applied;
    longint            afc_since;

    function new(virtual scv_adc_if vif, int edge_offset);
      this.vif         = vif;
      this.edge_offset = edge_offset;
      index    = 0;
      playing  = 0;
      done     = 0;
      afc_settle    = 0;
      afc_requested = 0;
      afc_applied   = 0;
      afc_since     = 0;
    endfunction

    function void open(string dir, longint samples, bit zero_if);
      rf_fd = $fopen({dir, "/rf.txt"}, "r");
      if (rf_fd == 0) fail("adc", $sformatf("cannot open %s/rf.txt", dir));
      log_fd = $fopen({dir, "/adc_driven.txt"}, "w");
      total  = samples;
      tuner  = new(zero_if);
    endfunction

    // Samples change a quarter period before a rising edge of clk_adc
    task run();
      int          re[2];
      int          im[2];
      int          adc_i[2];
      int          adc_q[2];
      int unsigned agc[2];
      int          afc;
      int          count;
      vif.adc_i = '0;
      vif.adc_q = '0;
      #(edge_offset + ADC_PERIOD / 4);
      forever begin
        #(ADC_PERIOD);
        if (!playing || done) begin
          vif.adc_i = '0;
          vif.adc_q = '0;
          continue;
        end
        count = $fscanf(rf_fd, "%d %d %d %d", re[0], im[0], re[1], im[1]);
        if (count != 4) begin
          fail("adc", $sformatf("rf.txt ended at sample %0d of %0d", index, total));
          done = 1;
          continue;
        end
        for (int b = 0; b < 2; b++) agc[b] = vif.agc_word[b];
        afc = settled_afc(signed_field(32'(vif.afc_word), 0, NCO_W));
        tuner.apply(re, im, agc, afc, adc_i, adc_q);
        for (int b = 0; b < 2; b++) begin
          vif.adc_i[b] = adc_i[b][11:0];
          vif.adc_q[b] = adc_q[b][11:0];
        end
        $fdisplay(log_fd, "%0d %0d %0d %0d %0d %0d %0d", adc_i[0], adc_q[0], adc_i[1], adc_q[1],
                  agc[0], agc[1], afc);
        index++;
        if (index >= total) begin
          done = 1;
          $fclose(rf_fd);
          $fclose(log_fd);
        end
      end
    endtask

    // A retuning tuner takes a new afc_word only after it has been asked for
    // it for afc_settle samples. With afc_settle at 0 the word acts at once.
    function int settled_afc(int word);
      if (afc_settle == 0) return word;
      if (word != afc_requested) begin
        afc_requested = word;
        afc_since     = index;
      end
      if (index - afc_since >= afc_settle) afc_applied = afc_requested;
      return afc_applied;
    endfunction

    task wait_sample(longint target);
      while (index < target && !done) #(ADC_PERIOD);
    endtask

    task wait_done();
      while (!done) #(64 * ADC_PERIOD);
    endtask
  endclass

  typedef struct {
    bit          write;
    int unsigned addr;
    int unsigned data;
    int unsigned strb;
    int unsigned expect_data;
    int unsigned expect_mask;
    int          expect_err;
    string       name;
  } apb_op_t;

  // Wait for the next point a quarter period after a rising edge of clk. The
  // bench drives there and samples half a period later, so it never races the
  // design and needs no clocking block.
  task automatic align_to_clk();
    longint unsigned since_edge = ($time + CLK_PERIOD - CLK_PERIOD / 2) % CLK_PERIOD;
    #((CLK_PERIOD / 4 + CLK_PERIOD - since_edge) % CLK_PERIOD);
  endtask

  // APB4 requester. Firmware posts operations with expected results, the
  // driver runs them in order and checks every response.
  class scv_apb_driver;
    virtual scv_apb_if vif;
    scv_rng            rng;
    semaphore          bus;
    apb_op_t           posted[$];
    int                regs_fd;
    int unsigned       extra_wait;
    longint unsigned   transfers;

    function new(virtual scv_apb_if vif, scv_rng rng);
      this.vif   = vif;
      this.rng   = rng;
      bus        = new(1);
      regs_fd    = 0;
      extra_wait = 0;
      transfers  = 0;
    endfunction

    function void idle();
      vif.psel    = 0;
      vif.penable = 0;
      vif.pwrite  = 0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.pprot   = '0;
    endfunction

    function void post(apb_op_t op);
      posted.push_back(op);
    endfunction

    // One transfer from a quarter point; the caller holds the bus
    task transfer(input bit write, input int unsigned addr, input int unsigned data,
                  input int unsigned strb, output int unsigned rdata, output bit err);
      int waits = 0;
      vif.psel    = 1;
      vif.penable = 0;
      vif.pwrite  = write;
      vif.paddr   = addr[17:0];
      vif.pwdata  = write ? data : int'(rng.next());
      vif.pstrb   = write ? strb[3:0] : 4'b0;
      vif.pprot   = 3'(rng.below(8));
      #(CLK_PERIOD);
      vif.penable = 1;
      forever begin
        #(CLK_PERIOD / 2);
        if (vif.pready === 1'b1) break;
        #(CLK_PERIOD - CLK_PERIOD / 2);
        waits++;
        if (waits > APB_READY_MAX + int'(extra_wait) + 1000) begin
          fail("apb", $sformatf("no pready for address 0x%05h", addr));
          break;
        end
      end
      if (waits > APB_READY_MAX + int'(extra_wait))
        fail("apb", $sformatf("pready after %0d wait cycles at 0x%05h", waits, addr));
      rdata = vif.prdata;
      err   = vif.pslverr;
      #(CLK_PERIOD - CLK_PERIOD / 2);
      vif.psel    = 0;
      vif.penable = 0;
      transfers++;
    endtask

    task access(input bit write, input int unsigned addr, input int unsigned data,
                input int unsigned strb, output int unsigned rdata, output bit err);
      bus.get();
      align_to_clk();
      transfer(write, addr, data, strb, rdata, err);
      bus.put();
    endtask

    task read(input string name, output int unsigned rdata);
      bit err;
      access(0, fw_reg(name), 0, 0, rdata, err);
      if (err) fail("apb", $sformatf("read of %s answered pslverr", name));
    endtask

    task write(input string name, input int unsigned data);
      int unsigned rdata;
      bit          err;
      access(1, fw_reg(name), data, 4'hF, rdata, err);
      if (err) fail("apb", $sformatf("write of %s answered pslverr", name));
    endtask

    function void check(apb_op_t op, int unsigned rdata, bit err);
      string kind = op.write ? "write" : "read";
      if (op.expect_err >= 0 && err != bit'(op.expect_err))
        fail("apb", $sformatf("%s 0x%05h (%s): pslverr %0d, expected %0d", kind, op.addr, op.name,
                              err, op.expect_err));
      if (!op.write && ((rdata ^ op.expect_data) & op.expect_mask) != 0)
        fail("apb", $sformatf("read 0x%05h (%s): 0x%08h, expected 0x%08h under mask 0x%08h",
                              op.addr, op.name, rdata, op.expect_data, op.expect_mask));
      if (!op.write && regs_fd != 0 && op.name.len() > 0 && op.expect_mask == 0)
        $fdisplay(regs_fd, "%s %0d", op.name, rdata);
    endfunction

    // Run everything firmware has posted
    task run_posted();
      apb_op_t     op;
      int unsigned rdata;
      bit          err;
      bus.get();
      align_to_clk();
      while (posted.size() > 0) begin
        op = posted.pop_front();
        transfer(op.write, op.addr, op.data, op.strb, rdata, err);
        check(op, rdata, err);
      end
      bus.put();
    endtask
  endclass

  typedef struct {
    int unsigned tdata;
    int unsigned tuser;
    bit          tlast;
    longint      cycle;
  } axis_beat_t;

  // AXI4-Stream sink with seeded random backpressure. Stalls come in bursts of
  // 1 to 32 cycles, so that the output buffer really fills.
  class scv_axis_sink;
    virtual scv_axis_if vif;
    scv_rng             rng;
    int unsigned        stall_pct;
    bit                 hold;

    function new(virtual scv_axis_if vif, scv_rng rng, int unsigned stall_pct);
      this.vif       = vif;
      hold           = 0;
      this.rng       = rng;
      this.stall_pct = (stall_pct > 95) ? 95 : stall_pct;
    endfunction

    task run();
      int unsigned ready_mean;
      vif.tready = 1'b0;
      align_to_clk();
      vif.tready = 1'b1;
      if (stall_pct == 0) return;
      ready_mean = 16 * (100 - stall_pct) / stall_pct + 1;
      forever begin
        while (hold) begin
          vif.tready = 1'b0;
          #(CLK_PERIOD);
        end
        vif.tready = 1'b1;
        #((1 + rng.below(2 * ready_mean)) * CLK_PERIOD);
        vif.tready = 1'b0;
        #((1 + rng.below(32)) * CLK_PERIOD);
      end
    endtask
  endclass

  virtual class scv_beat_listener;
    pure virtual function void beat(axis_beat_t item);
  endclass

  // Passive handshake monitor, draining what the interface collected
  class scv_axis_monitor;
    virtual scv_axis_if vif;
    scv_beat_listener   listener;
    longint             last_beat_cycle;
    longint unsigned    beat_count;

    function new(virtual scv_axis_if vif, scv_beat_listener listener);
      this.vif        = vif;
      this.listener   = listener;
      last_beat_cycle = 0;
      beat_count      = 0;
    endfunction

    function void drain();
      axis_beat_t item;
      while (vif.accepted.size() > 0) begin
        {item.cycle, item.tlast, item.tuser, item.tdata} = vif.accepted.pop_front();
        last_beat_cycle = item.cycle;
        beat_count++;
        listener.beat(item);
      end
    endfunction

    task run();
      forever begin
        #(64 * CLK_PERIOD);
        drain();
      end
    endtask
  endclass

  function automatic bit symbol_follows(int unsigned previous, int unsigned current);
    int unsigned distance = (current - previous) & 16'hFFFF;
    return distance != 0 && distance < 32768;
  endfunction

  // Structural rules of the HP and LP soft-bit ports
  class scv_soft_checker extends scv_beat_listener;
    string            name;
    bit               low_priority;
    int               fd;
    scv_symbol_format formats[$];
    int               allowed_beats[$];
    int               soft_max;

    bit               in_packet;
    int unsigned      packet_symbol;
    bit               packet_drop;
    int               packet_beats;
    bit               have_last;
    int unsigned      last_symbol;
    int unsigned      symbols[$];
    longint unsigned  total_symbols;
    longint unsigned  drop_flags;

    function new(string name, bit low_priority, string path);
      this.name         = name;
      this.low_priority = low_priority;
      fd                = $fopen(path, "w");
      if (fd == 0) fail(name, $sformatf("cannot write %s", path));
      soft_max      = 3;
      total_symbols = 0;
      drop_flags    = 0;
      reset();
    endfunction

    function void reset();
      in_packet = 0;
      have_last = 0;
      symbols.delete();
    endfunction

    function void add_format(scv_symbol_format format);
      int beats;
      formats.push_back(format);
      if (format.soft4) soft_max = 7;
      for (int m = 0; m < 2; m++) begin
        if (!format.blind && m != format.mode) continue;
        beats = low_priority ? format.lp_beats(m) : format.hp_beats(m);
        if (beats > 0) allowed_beats.push_back(beats);
      end
    endfunction

    function bit beats_allowed(int beats);
      foreach (allowed_beats[i]) if (allowed_beats[i] == beats) return 1;
      return 0;
    endfunction

    virtual function void beat(axis_beat_t item);
      int unsigned symbol = item.tuser[15:0];
      bit          drop   = item.tuser[16];
      int          soft0  = signed_field(item.tdata, 0, 4);
      int          soft1  = signed_field(item.tdata, 4, 4);

      $fdisplay(fd, "%0d %0d %0d %0d %0d", symbol, drop, item.tlast, soft0, soft1);

      if (allowed_beats.size() == 0) begin
        fail(name, $sformatf("beat of symbol %0d on a port that carries no bits", symbol));
        return;
      end
      if (soft0 < -soft_max || soft0 > soft_max || soft1 < -soft_max || soft1 > soft_max)
        fail(name, $sformatf("soft values %0d %0d outside +-%0d", soft0, soft1, soft_max));

      // Packet start and continuity
      if (in_packet && symbol != packet_symbol) begin
        fail(name, $sformatf("symbol %0d split: beat of symbol %0d after %0d of its beats",
                             packet_symbol, symbol, packet_beats));
        in_packet = 0;
      end
      if (!in_packet) begin
        if (have_last && !symbol_follows(last_symbol, symbol))
          fail(name, $sformatf("symbol %0d after %0d: repeated or out of order", symbol, last_symbol));
        if (have_last && drop && ((symbol - last_symbol) & 16'hFFFF) == 1)
          fail(name, $sformatf("symbol %0d carries the drop flag but follows %0d directly",
                               symbol, last_symbol));
        in_packet     = 1;
        packet_symbol = symbol;
        packet_drop   = drop;
        packet_beats  = 0;
        if (drop) drop_flags++;
      end else if (drop != packet_drop) begin
        fail(name, $sformatf("drop flag changes inside symbol %0d", symbol));
      end
      packet_beats++;

      // Packet end
      if (item.tlast) begin
        if (!beats_allowed(packet_beats))
          fail(name, $sformatf("symbol %0d has %0d beats, expected one of %p", symbol,
                               packet_beats, allowed_beats));
        symbols.push_back(symbol);
        total_symbols++;
        last_symbol = symbol;
        have_last   = 1;
        in_packet   = 0;
      end
    endfunction

    function void close();
      $fclose(fd);
    endfunction
  endclass

  // Structural rules of the monitor port
  class scv_mon_checker extends scv_beat_listener;
    int               fd;
    int               modes[$];
    int               data_cells[2];
    int unsigned      carrier_map[2][int];

    bit               in_packet;
    bit               packet_ended;
    int unsigned      packet_symbol;
    int               packet_mode;
    int unsigned      next_carrier;
    bit               packet_gap;
    int               packet_data;
    bit [3:0]         phases;
    bit               phase_reported;
    bit               have_last;
    int unsigned      last_symbol;
    longint unsigned  total_symbols;
    longint unsigned  gap_flags;
    longint unsigned  mode_symbols[2];

    function new(string path);
      fd = $fopen(path, "w");
      if (fd == 0) fail("mon", $sformatf("cannot write %s", path));
      total_symbols  = 0;
      gap_flags      = 0;
      mode_symbols   = '{0, 0};
      phase_reported = 0;
      reset();
    endfunction

    function void reset();
      in_packet    = 0;
      packet_ended = 1;
      have_last    = 0;
    endfunction

    function void add_format(scv_symbol_format format);
      for (int m = 0; m < 2; m++) begin
        if (!format.blind && m != format.mode) continue;
        if (!(m inside {modes})) modes.push_back(m);
        data_cells[m] = format.data_cells[m];
      end
    endfunction

    // Cell kind against the carrier map. Scattered pilots also narrow down the
    // symbol's pilot phase, which must leave at least one candidate.
    function void check_kind(int unsigned carrier, int unsigned kind, int unsigned symbol);
      int unsigned entry;
      bit          tps;
      bit          continual;
      bit [3:0]    scattered;
      if (modes.size() != 1 || !carrier_map[modes[0]].exists(carrier)) return;
      entry     = carrier_map[modes[0]][carrier];
      tps       = entry[5];
      continual = entry[4];
      scattered = entry[3:0];
      if ((kind == 3) != tps || (kind == 2 && !continual) || (kind == 1 && scattered == 0) ||
          (kind == 0 && (tps || continual)))
        fail("mon", $sformatf("symbol %0d carrier %0d has kind %0d, map entry 0x%02h", symbol,
                              carrier, kind, entry));
      if (kind == 1) phases &= scattered;
      else phases &= ~scattered;
      if (phases == 0 && !phase_reported) begin
        fail("mon", $sformatf("no scattered-pilot phase fits the cell kinds of symbol %0d", symbol));
        phase_reported = 1;
      end
    endfunction

    function bit is_last_carrier(int unsigned carrier, output int mode);
      foreach (modes[i]) begin
        if (carrier == active_carriers(modes[i]) - 1) begin
          mode = modes[i];
          return 1;
        end
      end
      return 0;
    endfunction

    virtual function void beat(axis_beat_t item);
      int unsigned symbol  = item.tuser[15:0];
      int unsigned carrier = item.tuser[28:16];
      bit          gap     = item.tuser[29];
      int unsigned kind    = item.tuser[31:30];
      int          real_part = signed_field(item.tdata, 0, 12);
      int          imag_part = signed_field(item.tdata, 12, 12);
      int unsigned csi     = item.tdata[31:24];
      int          mode;

      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %0d", symbol, carrier, kind, gap, item.tlast,
                real_part, imag_part, csi);
      if (gap) gap_flags++;

      if (!in_packet || symbol != packet_symbol) begin
        if (!packet_ended && !gap)
          fail("mon", $sformatf("symbol %0d ended without tlast and symbol %0d has no gap flag",
                                packet_symbol, symbol));
        if (have_last && !symbol_follows(last_symbol, symbol))
          fail("mon", $sformatf("symbol %0d after %0d: repeated or out of order", symbol, last_symbol));
        if (!gap && carrier != 0)
          fail("mon", $sformatf("symbol %0d starts at carrier %0d without gap flag", symbol, carrier));
        in_packet     = 1;
        packet_ended  = 0;
        packet_symbol = symbol;
        packet_gap    = gap;
        packet_data   = 0;
        phases        = 4'hF;
        have_last     = 1;
        last_symbol   = symbol;
      end else begin
        if (carrier < next_carrier)
          fail("mon", $sformatf("symbol %0d carrier %0d after %0d", symbol, carrier, next_carrier - 1));
        else if (!gap && carrier != next_carrier)
          fail("mon", $sformatf("symbol %0d skips from carrier %0d to %0d without gap flag", symbol,
                                next_carrier - 1, carrier));
        else if (gap && carrier == next_carrier)
          fail("mon", $sformatf("symbol %0d carrier %0d has a gap flag but none is missing", symbol,
                                carrier));
        packet_gap |= gap;
      end
      next_carrier = carrier + 1;
      if (kind == 0) packet_data++;
      check_kind(carrier, kind, symbol);

      if (item.tlast) begin
        if (!is_last_carrier(carrier, mode)) begin
          fail("mon", $sformatf("tlast on carrier %0d of symbol %0d", carrier, symbol));
        end else if (!packet_gap && packet_data != data_cells[mode]) begin
          fail("mon", $sformatf("symbol %0d has %0d data cells, expected %0d", symbol, packet_data,
                                data_cells[mode]));
        end
        packet_ended = 1;
        in_packet    = 0;
        total_symbols++;
        if (is_last_carrier(carrier, mode)) mode_symbols[mode]++;
      end else if (modes.size() == 1 && carrier == active_carriers(modes[0]) - 1) begin
        fail("mon", $sformatf("no tlast on the last carrier of symbol %0d", symbol));
      end
    endfunction

    function void close();
      $fclose(fd);
    endfunction
  endclass


  scv_apb_driver apb_target;

  export "DPI-C" function tb_apb_post;

  // Firmware entry point for every APB operation it wants run
  function automatic void tb_apb_post(input int write, input int unsigned addr,
                                      input int unsigned data, input int strb,
                                      input int unsigned expect_data,
                                      input int unsigned expect_mask, input int expect_err,
                                      input string name);
    apb_op_t op;
    op.write       = write != 0;
    op.addr        = addr;
    op.data        = data;
    op.strb        = strb;
    op.expect_data = expect_data;
    op.expect_mask = expect_mask;
    op.expect_err  = expect_err;
    op.name        = name;
    if (apb_target == null) fail("fw", "APB operation posted before the driver exists");
    else apb_target.post(op);
  endfunction

  `include "scv_tb_chan.svh"

  class scv_env;
    virtual scv_adc_if  adc_vif;
    virtual scv_apb_if  apb_vif;
    virtual scv_axis_if hp_vif;
    virtual scv_axis_if lp_vif;
    virtual scv_axis_if mon_vif;

    string              test_name;
    string              dir;
    longint unsigned    seed;
    scv_rng             rng;
    scv_rng             apb_rng;
    scv_keyval          settings;
    scv_keyval          run_info;
    scv_symbol_format   format;

    scv_adc_driver      adc;
    scv_apb_driver      apb;
    scv_axis_sink       hp_sink;
    scv_axis_sink       lp_sink;
    scv_axis_sink       mon_sink;
    scv_soft_checker    hp_check;
    scv_soft_checker    lp_check;
    scv_mon_checker     mon_check;
    scv_axis_monitor    hp_mon;
    scv_axis_monitor    lp_mon;
    scv_axis_monitor    mon_mon;

    // Run state
    bit                 enabled;
    bit                 locked;
    bit                 poll_enable;
    bit                 tps_poll;
    int                 tps_fd;
    int unsigned        last_mer_symbol;
    int unsigned        last_state;
    longint             last_event;
    longint             locked_since;
    longint             acq_start;
    bit                 acq_waiting;
    int unsigned        acq_bound;
    int unsigned        quiet_periods;
    int unsigned        symbol_bound;
    int unsigned        adc_resets;
    longint             cycle_limit;
    real                wall_start;
    real                cycle_use_max;
    int                 cycles_limit_pct;

    function new(virtual scv_adc_if adc_vif, virtual scv_apb_if apb_vif,
                 virtual scv_axis_if hp_vif, virtual scv_axis_if lp_vif,
                 virtual scv_axis_if mon_vif);
      this.adc_vif = adc_vif;
      this.apb_vif = apb_vif;
      this.hp_vif  = hp_vif;
      this.lp_vif  = lp_vif;
      this.mon_vif = mon_vif;
      if (!$value$plusargs("test=%s", test_name)) test_name = "";
      if (!$value$plusargs("case_dir=%s", dir)) dir = "";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      rng            = new(seed);
      apb_rng        = new(seed + 17);
      apb            = new(apb_vif, apb_rng);
      apb_target     = apb;
      adc            = new(adc_vif, ADC_OFFSET);
      enabled        = 0;
      locked         = 0;
      poll_enable    = 0;
      tps_poll       = 1;
      tps_fd         = 0;
      acq_waiting    = 0;
      locked_since   = 0;
      quiet_periods  = 8;
      last_event     = 0;
      adc_resets     = 0;
      cycle_use_max  = 0.0;
      cycles_limit_pct = 0;
      last_mer_symbol = 32'hFFFF_FFFF;
      last_state     = 32'hFFFF_FFFF;
      wall_start     = fw_wall_seconds();
    endfunction

    function longint now();
      return hp_vif.cycle;
    endfunction

    function longint last_soft_beat();
      return (hp_mon.last_beat_cycle > lp_mon.last_beat_cycle) ? hp_mon.last_beat_cycle
                                                               : lp_mon.last_beat_cycle;
    endfunction

    function longint last_any_beat();
      return (last_soft_beat() > mon_mon.last_beat_cycle) ? last_soft_beat()
                                                          : mon_mon.last_beat_cycle;
    endfunction

    // Ports, checkers and backpressure
    function void build_ports(int hp_stall, int lp_stall, int mon_stall, string out_dir);
      scv_rng hp_rng  = new(seed + 101);
      scv_rng lp_rng  = new(seed + 102);
      scv_rng mon_rng = new(seed + 103);
      hp_check  = new("hp", 0, {out_dir, "/hp.txt"});
      lp_check  = new("lp", 1, {out_dir, "/lp.txt"});
      mon_check = new({out_dir, "/mon.txt"});
      hp_sink   = new(hp_vif, hp_rng, hp_stall);
      lp_sink   = new(lp_vif, lp_rng, lp_stall);
      mon_sink  = new(mon_vif, mon_rng, mon_stall);
      hp_mon    = new(hp_vif, hp_check);
      lp_mon    = new(lp_vif, lp_check);
      mon_mon   = new(mon_vif, mon_check);
    endfunction

    function void add_format(scv_symbol_format f);
      hp_check.add_format(f);
      lp_check.add_format(f);
      mon_check.add_format(f);
    endfunction

    task start_background();
      fork
        adc.run();
        hp_sink.run();
        lp_sink.run();
        mon_sink.run();
        hp_mon.run();
        lp_mon.run();
        mon_mon.run();
        poll();
      join_none
    endtask

    // Test end
    function void finish();
      real wall = fw_wall_seconds() - wall_start;
      real rate = (wall > 0.0) ? real'(now()) / wall : 0.0;
      if (hp_check != null) hp_check.close();
      if (lp_check != null) lp_check.close();
      if (mon_check != null) mon_check.close();
      if (tps_fd != 0) $fclose(tps_fd);
      scv_chan_hooks::close();
      if (apb.regs_fd != 0) $fclose(apb.regs_fd);
      $display("%s: %0d cycles, %0.1f s wall, %0.0f cycles/s, %0d APB transfers", test_name, now(),
               wall, rate, apb.transfers);
      if (error_count != 0) $fatal(1, "%s FAILED with %0d errors", test_name, error_count);
      $display("%s PASSED", test_name);
      $finish;
    endfunction

    function void abort(string what);
      fail("watchdog", what);
      finish();
    endfunction

    // Both resets start high for a moment, so that every flop sees an edge
    task initial_reset();
      int unsigned rdata;
      bit          err;
      apb.idle();
      apb_vif.rst_n = 1;
      adc_vif.rst_n = 1;
      #(CLK_PERIOD / 4);
      apb_vif.rst_n = 0;
      adc_vif.rst_n = 0;
      #(20 * CLK_PERIOD + 3 * ADC_PERIOD + rng.below(ADC_PERIOD));
      adc_vif.rst_n = 1;

      // A read whose setup phase falls inside the reset must complete after the window
      apb.bus.get();
      align_to_clk();
      fork
        begin
          apb.extra_wait = RESET_WINDOW + 3;
          apb.transfer(0, fw_reg("ID"), 0, 0, rdata, err);
          apb.extra_wait = 0;
        end
        begin
          #(CLK_PERIOD + rng.below(CLK_PERIOD) + 1);
          apb_vif.rst_n = 1;
        end
      join
      if (err || rdata != fw_id_value())
        fail("reset", $sformatf("read of ID started in reset: 0x%08h, pslverr %0d", rdata, err));
      apb.bus.put();
      #(16 * ADC_PERIOD);
    endtask

    // Read in the first cycle after a reset ends; caller holds the bus
    task first_access(string name, int unsigned expected);
      int unsigned rdata;
      bit          err;
      align_to_clk();
      apb.extra_wait = RESET_WINDOW + 1;
      apb.transfer(0, fw_reg(name), 0, 0, rdata, err);
      apb.extra_wait = 0;
      if (err) fail("reset", $sformatf("first access after reset (%s) answered pslverr", name));
      if (rdata != expected)
        fail("reset", $sformatf("first access after reset read %s = 0x%08h, expected 0x%08h", name,
                                rdata, expected));
    endtask

    task core_reset(longint hold_adc_periods);
      apb.bus.get();
      #(rng.below(CLK_PERIOD) + 1);
      apb_vif.rst_n = 0;
      enabled     = 0;
      locked      = 0;
      acq_waiting = 0;
      adc_resets  = 0;
      drain_monitors();
      hp_check.reset();
      lp_check.reset();
      mon_check.reset();
      #(hold_adc_periods * ADC_PERIOD + rng.below(CLK_PERIOD) + 1);
      apb_vif.rst_n = 1;
      last_event = now();
      first_access("ID", fw_id_value());
      apb.bus.put();
      fw_check_core_reset_values();
      apb.run_posted();
    endtask

    task adc_reset(longint hold_adc_periods);
      int unsigned status;
      int unsigned value;
      bit          err;
      int          tries;
      #(rng.below(ADC_PERIOD) + 1);
      adc_vif.rst_n = 0;
      adc_resets++;
      last_event = now();
      if (hold_adc_periods > 8) begin
        #(8 * ADC_PERIOD);
        apb.read("STATUS", status);
        if (!fw_field("STATUS.ADC_RESET", status))
          fail("reset", "STATUS.ADC_RESET reads 0 while the ADC domain is in reset");
        #((hold_adc_periods - 8) * ADC_PERIOD);
      end else begin
        #(hold_adc_periods * ADC_PERIOD);
      end
      apb.bus.get();
      #(rng.below(ADC_PERIOD) + 1);
      adc_vif.rst_n = 1;
      align_to_clk();
      apb.transfer(0, fw_reg("STATUS"), 0, 0, status, err);
      if (err) fail("reset", "first access after the ADC reset answered pslverr");
      apb.bus.put();
      last_event = now();

      // The FIFO restarts, and the gap event follows
      tries = 0;
      do begin
        #(64 * CLK_PERIOD);
        apb.read("STATUS", status);
        tries++;
      end while (fw_field("STATUS.ADC_RESET", status) && tries < 64);
      if (fw_field("STATUS.ADC_RESET", status))
        fail("reset", "STATUS.ADC_RESET still 1 4096 cycles after the ADC reset ended");
      tries = 0;
      do begin
        #(64 * CLK_PERIOD);
        apb.read("IRQ_STATUS", value);
        tries++;
      end while (!fw_field("IRQ_STATUS.GAP", value) && tries < 64);
      if (!fw_field("IRQ_STATUS.GAP", value))
        fail("reset", "IRQ_STATUS.GAP not set after an ADC reset");
      apb.read("GAPS", value);
      if (value < adc_resets)
        fail("reset", $sformatf("GAPS reads %0d after %0d ADC resets", value, adc_resets));

      // An enabled receiver goes back to search, so lock must drop
      if (enabled) begin
        tries = 0;
        do begin
          apb.read("STATUS", status);
          if (!fw_field("STATUS.LOCKED", status)) break;
          #(256 * CLK_PERIOD);
          tries++;
        end while (tries * 256 < symbol_bound);
        if (fw_field("STATUS.LOCKED", status))
          fail("reset", "STATUS.LOCKED still set a symbol period after the gap event");
      end
    endtask

    // Firmware bring-up: tables, configuration, commit, enable
    task commit_and_wait(int unsigned bound);
      int unsigned status;
      longint      start;
      fw_commit();
      apb.run_posted();
      start = now();
      forever begin
        apb.read("STATUS", status);
        if (!fw_field("STATUS.COMMIT_PENDING", status)) break;
        if (now() - start > bound) begin
          fail("commit", $sformatf("commit still pending after %0d cycles", now() - start));
          break;
        end
      end
    endtask

    task bring_up(bit load_tables);
      int count;
      if (load_tables) begin
        count = fw_load_tables({dir, "/tables.txt"}, 97);
        if (count <= 0) abort("tables.txt missing or malformed");
        apb.run_posted();
        $display("%0t loaded %0d table entries", $time, count);
      end else begin
        if (fw_verify_tables({dir, "/tables.txt"}, 41) <= 0) abort("tables.txt missing or malformed");
        apb.run_posted();
      end
      if (fw_configure({dir, "/config.txt"}) != 0) abort("config.txt missing or malformed");
      apb.run_posted();
      commit_and_wait(4096 + 512);
      void'(fw_check_active({dir, "/config.txt"}));
      apb.run_posted();
      fw_enable(32'h1FF);
      apb.run_posted();
      enabled     = 1;
      poll_enable = 1;
      start_acquisition();
    endtask

    function void start_acquisition();
      acq_waiting = 1;
      acq_start   = now();
      last_event  = now();
    endfunction

    // Periodic status, TPS FIFO, MER and cycle-use polling, plus the watchdog
    task poll();
      int unsigned status;
      int unsigned value;
      int unsigned mer;
      int unsigned cycles;
      int          mode;
      int          guard;
      real         share;
      forever begin
        #(4096 * CLK_PERIOD);
        if (now() > cycle_limit) abort($sformatf("cycle limit of %0d reached", cycle_limit));
        if (!poll_enable) continue;
        apb.read("STATUS", status);
        if (fw_field("STATUS.LOCKED", status) && !locked) locked_since = now();
        locked = fw_field("STATUS.LOCKED", status);
        if ((status & 32'hFF) != last_state) begin
          last_state = status & 32'hFF;
          $display("%0t sequencer state %0d, locked %0d, mode %0d, guard %0d", $time,
                   fw_field("STATUS.STATE", status), locked, fw_field("STATUS.MODE", status),
                   fw_field("STATUS.GUARD", status));
        end
        mode   = fw_field("STATUS.MODE", status);
        guard  = fw_field("STATUS.GUARD", status);
        if (tps_poll && !fw_field("STATUS.TPS_EMPTY", status)) begin
          for (int i = 0; i < 17; i++) begin
            apb.read("TPS_FIFO", value);
            if (!fw_field("TPS_FIFO.VALID", value)) break;
            $fdisplay(tps_fd, "%0d %0d", fw_field("TPS_FIFO.COUNT", value),
                      fw_field("TPS_FIFO.BIT", value));
          end
        end
        apb.read("MER_SYMBOL", value);
        if (value != last_mer_symbol) begin
          last_mer_symbol = value;
          apb.read("MER", mer);
          apb.read("CYCLES", cycles);
          share = 100.0 * real'(cycles) / real'(symbol_cycles(mode, guard));
          if (share > cycle_use_max) cycle_use_max = share;
          $display("%0t symbol %0d: MER %0.2f dB, %0d cycles (%0.1f%% of the symbol period%s)",
                   $time, value & 32'hFFFF, real'(mer) / 16.0, cycles, share,
                   (cycles_limit_pct > 0) ? $sformatf(", limit %0d%%", cycles_limit_pct) : "");
          scv_chan_hooks::symbol_read(this, value, mer, cycles, status);
        end
        watchdog();
      end
    endtask

    function void watchdog();
      longint t = now();
      longint quiet_since;
      if (acq_waiting && enabled) begin
        if (last_soft_beat() > acq_start + 2 * symbol_bound) begin
          acq_waiting = 0;
          $display("%0t first soft bits %0.1f symbol periods after the start of acquisition", $time,
                   real'(last_soft_beat() - acq_start) / real'(symbol_bound));
        end else if (t - acq_start > acq_bound && !adc.done) begin
          abort($sformatf("no soft bits within %0d cycles of the start of acquisition", acq_bound));
        end
      end
      quiet_since = last_soft_beat();
      if (locked_since > quiet_since) quiet_since = locked_since;
      if (last_event > quiet_since) quiet_since = last_event;
      if (locked && t - quiet_since > quiet_periods * symbol_bound)
        abort($sformatf("no soft bits for %0d cycles while STATUS.LOCKED is set", t - quiet_since));
    endfunction

    // Drain the pipeline after the last sample, then read the statistics
    function void drain_monitors();
      hp_mon.drain();
      lp_mon.drain();
      mon_mon.drain();
    endfunction

    // After a return to search the symbol count may start afresh
    function void forget_order();
      drain_monitors();
      hp_check.have_last  = 0;
      lp_check.have_last  = 0;
      mon_check.have_last = 0;
    endfunction

    function bit packets_open();
      return hp_check.in_packet || lp_check.in_packet || mon_check.in_packet;
    endfunction

    // The receiver is disabled as soon as the input ends, because every later
    // symbol would be equalized with pilots taken from the silence after it.
    // Symbols already admitted must still leave whole before the statistics
    // are read and compared with the ports.
    task drain_and_report(string out_dir);
      longint      start;
      int unsigned delivered;
      int unsigned mon_drops;
      poll_enable = 0;
      fw_disable();
      apb.run_posted();
      enabled = 0;
      start   = now();
      do begin
        #(1024 * CLK_PERIOD);
        drain_monitors();
      end while ((now() - last_any_beat() < symbol_bound / 2 || packets_open()) &&
                 now() - start < 3 * symbol_bound);

      apb.regs_fd = $fopen({out_dir, "/regs.txt"}, "w");
      fw_read_final();
      apb.run_posted();
      $fclose(apb.regs_fd);
      apb.regs_fd = 0;

      if (hp_check.in_packet)
        fail("hp", $sformatf("symbol %0d left unfinished after %0d beats", hp_check.packet_symbol,
                             hp_check.packet_beats));
      if (lp_check.in_packet)
        fail("lp", $sformatf("symbol %0d left unfinished after %0d beats", lp_check.packet_symbol,
                             lp_check.packet_beats));
      // The monitor may drop any cell when its FIFO is full, the last one included,
      // and after the last symbol no beat is left to carry the gap flag
      apb.read("MON_DROPS", mon_drops);
      if (mon_check.in_packet && mon_drops == 0)
        fail("mon", $sformatf("symbol %0d left unfinished", mon_check.packet_symbol));
      else if (mon_check.in_packet)
        $display("%0t monitor symbol %0d ends without tlast after %0d monitor drops", $time,
                 mon_check.packet_symbol, mon_drops);

      // Statistics against what the ports carried since the last core reset
      apb.read("DELIVERED", delivered);
      if (delivered != hp_check.symbols.size())
        fail("stats", $sformatf("DELIVERED reads %0d, the HP port carried %0d whole symbols",
                                delivered, hp_check.symbols.size()));
      if (format.alpha != 0 && lp_check.symbols != hp_check.symbols)
        fail("stats", $sformatf("HP carried symbols %p, LP carried %p", hp_check.symbols,
                                lp_check.symbols));
      apb.read("MON_DROPS", mon_drops);
      if (mon_check.gap_flags > 0 && mon_drops == 0)
        fail("stats", "monitor gap flags seen but MON_DROPS reads 0");
      $display("%s: %0d HP symbols (%0d with drop flag), %0d LP symbols, %0d monitor symbols",
               test_name, hp_check.total_symbols, hp_check.drop_flags, lp_check.total_symbols,
               mon_check.total_symbols);
      if (cycle_use_max > 0.0) $display("%s: largest cycle use %0.1f%%", test_name, cycle_use_max);
    endtask

    // Reconfiguration through the shadow copy at given samples
    task run_commits(scv_symbol_format formats[$]);
      longint at;
      for (int i = 1; i < formats.size(); i++) begin
        at = run_info.get($sformatf("commit%0d_at", i - 1));
        adc.wait_sample(at);
        if (fw_commit_fields({dir, "/config.txt"}, formats[i].mode, formats[i].guard,
                             formats[i].constel, formats[i].alpha) != 0)
          abort("config.txt missing or malformed");
        apb.run_posted();
        $display("%0t commit of %s", $time, formats[i].describe());
        if (formats[i].mode != formats[i - 1].mode || formats[i].guard != formats[i - 1].guard) begin
          forget_order();
          start_acquisition();
        end
      end
    endtask

    // Top-level case from the model's generator
    task run_model_case();
      longint           samples;
      longint           reset_core_at;
      longint           reset_adc_at;
      longint           reset_len;
      scv_symbol_format formats[$];
      scv_symbol_format next;

      settings = new({dir, "/config.txt"});
      run_info = new({dir, "/run.txt"});
      format   = new();
      format.blind         = settings.get("blind");
      format.mode          = settings.get("mode");
      format.guard         = settings.get("guard");
      format.constel       = settings.get("constel");
      format.alpha         = settings.get("alpha");
      format.soft4         = settings.get("soft4");
      format.data_cells[0] = settings.get("data_cells_2k");
      format.data_cells[1] = settings.get("data_cells_8k");
      formats.push_back(format);
      for (int i = 0; i < run_info.get_or("commits", 0); i++) begin
        next = new format;
        next.mode    = run_info.get($sformatf("commit%0d_mode", i));
        next.guard   = run_info.get($sformatf("commit%0d_guard", i));
        next.constel = run_info.get($sformatf("commit%0d_constel", i));
        next.alpha   = run_info.get($sformatf("commit%0d_alpha", i));
        formats.push_back(next);
      end
      samples       = run_info.get("samples");
      reset_core_at = run_info.get_or("reset_core_at", -1);
      reset_adc_at  = run_info.get_or("reset_adc_at", -1);
      reset_len     = run_info.get_or("reset_len", 0);
      tps_poll      = run_info.get_or("tps_poll", 1) != 0;
      cycles_limit_pct = run_info.get_or("cycles_limit_pct", 0);
      if (error_count != 0) abort("case files incomplete");

      build_ports(run_info.get("hp_stall_pct"), run_info.get("lp_stall_pct"),
                  run_info.get("mon_stall_pct"), dir);
      symbol_bound = 0;
      foreach (formats[i]) begin
        add_format(formats[i]);
        if (formats[i].blind) symbol_bound = symbol_cycles(1, 3);
        else if (symbol_cycles(formats[i].mode, formats[i].guard) > symbol_bound)
          symbol_bound = symbol_cycles(formats[i].mode, formats[i].guard);
        $display("%s: %s", test_name, formats[i].describe());
      end
      load_carrier_map({dir, "/tables.txt"});
      tps_fd = $fopen({dir, "/tps.txt"}, "w");
      scv_chan_hooks::open(dir);
      adc.open(dir, samples, settings.get("input_zif") != 0);
      if (error_count != 0) abort("case files incomplete");

      // A case whose stimulus keeps a lock from delivering on purpose widens both bounds
      acq_bound     = symbol_bound *
                      run_info.get_or("acq_periods", 2 * 14 + settings.get_or("loss", 4));
      quiet_periods = run_info.get_or("quiet_periods", 8);
      cycle_limit   = samples * CLK_PER_ADC + 1_000_000 + 16 * longint'(symbol_bound);
      $display("%s: %0d samples", test_name, samples);

      start_background();
      initial_reset();
      bring_up(1);
      adc.playing = 1;

      fork
        if (reset_core_at >= 0) begin
          adc.wait_sample(reset_core_at);
          core_reset(reset_len);
          bring_up(0);
        end
        if (reset_adc_at >= 0) begin
          adc.wait_sample(reset_adc_at);
          adc_reset(reset_len);
          forget_order();
          start_acquisition();
        end
        if (formats.size() > 1) run_commits(formats);
        if (run_info.get_or("tps_hold_to", -1) >= 0)
          scv_chan_hooks::tps_overflow(this, run_info.get("tps_hold_from"), run_info.get("tps_hold_to"));
        if (run_info.get_or("fec_hold_from", -1) >= 0)
          scv_chan_hooks::hold_fec(this, run_info.get("fec_hold_from"), run_info.get("fec_hold_to"));
        if (run_info.get_or("hold_new_symbols", 0) > 0)
          scv_chan_hooks::hold_fec_into_mode(this, run_info.get("hold_from"), formats[$].mode,
                                             run_info.get("hold_new_symbols"));
        if (run_info.get_or("resync_after_first", 0) != 0) scv_chan_hooks::resync_after_first(this);
        if (run_info.get_or("resync_state", -1) >= 0)
          scv_chan_hooks::resync_in_state(this, run_info.get("resync_state"), run_info.get("resync_delay_pct"));
      join

      adc.wait_done();
      drain_and_report(dir);
      finish();
    endtask

    // Carrier map entries, for the monitor's cell kinds
    function void load_carrier_map(string path);
      int    fd;
      string sel;
      string region;
      int    index;
      int    value;
      fd = $fopen(path, "r");
      if (fd == 0) return;
      while ($fscanf(fd, "%s %s %d %d", sel, region, index, value) == 4) begin
        if (sel == "cmap") mon_check.carrier_map[(region == "8k") ? 1 : 0][index] = value;
      end
      $fclose(fd);
    endfunction

    task run();
      if (test_name == "regs_basic") run_regs_basic();
      else if (dir == "") abort("no +case_dir given");
      else if (is_timed_case()) run_sync_case();
      else if (is_disable_case()) run_disable_case();
      else run_model_case();
    endtask

    // Timed cases, in scv_tb_sync.svh
    extern function bit is_timed_case();
    extern task run_sync_case();

    // Disables during the integer search, in scv_tb_disable.svh
    extern function bit is_disable_case();
    extern task run_disable_case();

    task check_irq_pin(bit expected, string when);
      #(4 * CLK_PERIOD);
      if (apb_vif.irq !== expected)
        fail("irq", $sformatf("irq is %b %s, expected %b", apb_vif.irq, when, expected));
    endtask

    task wait_tables_free();
      int unsigned status;
      for (int i = 0; i < 16; i++) begin
        apb.read("STATUS", status);
        if (fw_field("STATUS.TABLES_FREE", status)) return;
      end
      fail("tables", "STATUS.TABLES_FREE still 0 after the receiver was disabled");
    endtask

    // Register map, strobes, errors, commit, table protection, TPS FIFO,
    // interrupts and both resets, without any signal
    task run_regs_basic();
      int unsigned gap;
      int unsigned commit_bound;
      int unsigned value;

      format               = new();
      format.mode          = 0;
      format.guard         = 3;
      format.constel       = 2;
      format.soft4         = 1;
      format.data_cells[0] = 1512;
      format.data_cells[1] = 6048;
      build_ports(30, 30, 30, (dir == "") ? "." : dir);
      add_format(format);
      symbol_bound = symbol_cycles(1, 3);
      cycle_limit  = 4_000_000;
      gap          = fw_field("IRQ_STATUS.GAP", 32'hFFFF_FFFF) << 3;
      commit_bound = 4096 + 512;
      start_background();
      initial_reset();

      // Reset values, strobes, unmapped and read-only addresses, statistics
      fw_check_reset_values();
      fw_check_tps_empty();
      fw_check_strobes();
      fw_check_unmapped();
      fw_check_read_only();
      fw_check_reset_values();
      fw_check_statistics_clear();
      apb.run_posted();

      // A shadow write alone never reaches the active copy
      fw_check_shadow_only(32'h05);
      apb.run_posted();
      #(5000 * CLK_PERIOD);
      fw_check_active_demap(32'h12);
      apb.run_posted();
      commit_and_wait(commit_bound);
      fw_check_active_demap(32'h05);
      apb.run_posted();

      // Tables: free while disabled, protected while enabled or blind
      fw_check_tables_free(0, 5);
      fw_check_tables_free(1, 5);
      fw_set_mode(0, 0, 3);
      apb.run_posted();
      commit_and_wait(commit_bound);
      fw_enable(0);
      fw_check_tables_enabled(5);
      fw_set_mode(1, 0, 3);
      apb.run_posted();
      commit_and_wait(commit_bound + symbol_bound);
      fw_check_tables_blind(5);
      fw_disable();
      apb.run_posted();
      wait_tables_free();
      fw_check_tables_free(0, 6);
      fw_check_tables_kept();
      apb.run_posted();

      // Interrupt status is write-one-to-clear, raised here by the gap event of an ADC reset
      fw_clear_irq(32'hFF);
      fw_check_irq(0, 32'hFF);
      fw_set_irq_enable(32'h1FF);
      apb.run_posted();
      check_irq_pin(0, "with no status bit set");
      fw_set_irq_enable(0);
      apb.run_posted();
      adc_reset(40);
      fw_check_irq(gap, gap);
      apb.run_posted();
      check_irq_pin(0, "with the gap bit set but not enabled");
      fw_set_irq_enable(gap);
      apb.run_posted();
      check_irq_pin(1, "with the gap bit set and enabled");
      fw_clear_irq(0);
      fw_check_irq(gap, gap);
      apb.run_posted();
      check_irq_pin(1, "after writing 0 to IRQ_STATUS");
      fw_clear_irq(gap);
      fw_check_irq(0, gap);
      apb.run_posted();
      check_irq_pin(0, "after clearing the gap bit");
      apb.read("GAPS", value);
      if (value == 0) fail("stats", "GAPS reads 0 after an ADC reset");
      fw_check_statistics_clear();
      apb.run_posted();

      // A processing reset returns every register to its reset value and keeps the tables
      fw_check_shadow_only(32'h05);
      fw_set_irq_enable(32'h1FF);
      apb.run_posted();
      core_reset(4);
      fw_check_tables_kept();
      apb.run_posted();

      #(1000 * CLK_PERIOD);
      drain_monitors();
      if (hp_check.total_symbols + lp_check.total_symbols + mon_check.total_symbols != 0)
        fail("ports", "beats delivered without any signal");
      finish();
    endtask
  endclass

`include "scv_tb_sync.svh"
`include "scv_tb_disable.svh"

endpackage
