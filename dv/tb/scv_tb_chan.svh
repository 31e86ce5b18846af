// Per-symbol register log, TPS FIFO overflow and FEC hold phases of the top-level bench

typedef class scv_env;

class scv_chan_hooks;
  localparam int unsigned IRQ_MON_DROP     = 32'h40;
  localparam int unsigned IRQ_TPS_OVERFLOW = 32'h80;

  static int symbols_fd = 0;

  static function void open(string dir);
    symbols_fd = $fopen({dir, "/symbols.txt"}, "w");
    if (symbols_fd == 0) fail("chan", $sformatf("cannot write %s/symbols.txt", dir));
  endfunction

  static function void close();
    if (symbols_fd != 0) $fclose(symbols_fd);
    symbols_fd = 0;
  endfunction

  // MER and MER_SYMBOL are two reads, so a symbol that ends between them would
  // pair one symbol's count with the next one's MER. Such a line is marked torn.
  static task symbol_read(scv_env env, int unsigned count, int unsigned mer, int unsigned cycles,
                          int unsigned status);
    int unsigned spread;
    int unsigned again;
    if (symbols_fd == 0) return;
    env.apb.read("SPREAD", spread);
    env.apb.read("MER_SYMBOL", again);
    $fdisplay(symbols_fd, "%0d %0d %0d %0d %0d %0d %0d", env.now(), count & 16'hFFFF, mer, cycles,
              spread, status, (again & 16'hFFFF) != (count & 16'hFFFF));
  endtask

  // TPS FIFO left unread between two samples: the overflow flag and its
  // interrupt must be up, the 16 oldest bits must be kept in order, and the
  // first bit pushed after the read-out must follow a gap in the counts.
  static task tps_overflow(scv_env env, longint from_sample, longint until_sample);
    int unsigned value;
    int unsigned kept[$];
    int unsigned last_count;
    int unsigned status;
    int          tries;

    env.adc.wait_sample(from_sample);
    env.tps_poll = 0;
    env.adc.wait_sample(until_sample);
    env.apb.read("IRQ_STATUS", value);
    if (!fw_field("IRQ_STATUS.TPS_OVERFLOW", value))
      fail("tps", $sformatf("IRQ_STATUS 0x%03h has no TPS_OVERFLOW after the FIFO was left unread",
                            value));
    env.apb.write("IRQ_ENABLE", IRQ_TPS_OVERFLOW);
    env.check_irq_pin(1, "with only TPS_OVERFLOW enabled after an overflow");

    for (int i = 0; i < 17; i++) begin
      env.apb.read("TPS_FIFO", value);
      if (!fw_field("TPS_FIFO.VALID", value)) break;
      kept.push_back(value);
      $fdisplay(env.tps_fd, "%0d %0d", fw_field("TPS_FIFO.COUNT", value),
                fw_field("TPS_FIFO.BIT", value));
    end
    $display("%0t TPS FIFO after overflow: %0d entries", $time, kept.size());
    if (kept.size() != 16) fail("tps", $sformatf("%0d entries read after overflow, expected 16",
                                                 kept.size()));
    for (int i = 1; i < kept.size(); i++) begin
      if (((fw_field("TPS_FIFO.COUNT", kept[i]) - fw_field("TPS_FIFO.COUNT", kept[i - 1])) & 8'hFF)
          != 1)
        fail("tps", $sformatf("entry %0d after overflow has count %0d after %0d", i,
                              fw_field("TPS_FIFO.COUNT", kept[i]),
                              fw_field("TPS_FIFO.COUNT", kept[i - 1])));
    end

    // Sticky until cleared
    env.apb.read("IRQ_STATUS", value);
    if (!fw_field("IRQ_STATUS.TPS_OVERFLOW", value))
      fail("tps", "TPS_OVERFLOW cleared by reading the FIFO");
    env.apb.write("IRQ_STATUS", IRQ_TPS_OVERFLOW);
    env.apb.read("IRQ_STATUS", value);
    if (fw_field("IRQ_STATUS.TPS_OVERFLOW", value))
      fail("tps", "TPS_OVERFLOW still set after a write of 1");
    env.check_irq_pin(0, "after TPS_OVERFLOW was cleared");

    // Monitor drops of this run, with their interrupt
    env.apb.read("MON_DROPS", value);
    if (value > 0) begin
      env.apb.write("IRQ_ENABLE", IRQ_MON_DROP);
      env.check_irq_pin(1, $sformatf("with only MON_DROP enabled after %0d monitor drops", value));
    end
    env.apb.write("IRQ_ENABLE", 32'h1FF);

    // The next bit that enters must come after the dropped ones
    if (kept.size() > 0) begin
      last_count = fw_field("TPS_FIFO.COUNT", kept[$]);
      tries = 0;
      do begin
        #(4096 * CLK_PERIOD);
        env.apb.read("STATUS", status);
        tries++;
      end while (fw_field("STATUS.TPS_EMPTY", status) && tries < 256);
      env.apb.read("TPS_FIFO", value);
      if (!fw_field("TPS_FIFO.VALID", value)) begin
        fail("tps", "no TPS bit entered the FIFO after the read-out");
      end else begin
        $display("%0t TPS FIFO: last kept count %0d, next count %0d", $time, last_count,
                 fw_field("TPS_FIFO.COUNT", value));
        if (((fw_field("TPS_FIFO.COUNT", value) - last_count) & 8'hFF) <= 1)
          fail("tps", $sformatf("count %0d follows the kept count %0d directly, so the oldest bits were dropped",
                                fw_field("TPS_FIFO.COUNT", value), last_count));
        $fdisplay(env.tps_fd, "%0d %0d", fw_field("TPS_FIFO.COUNT", value),
                  fw_field("TPS_FIFO.BIT", value));
      end
    end
    env.tps_poll = 1;
  endtask

  // A sink without random stalls keeps tready high and never looks at its hold flag
  static function void check_holdable(scv_env env);
    if (env.hp_sink.stall_pct == 0)
      fail("chan", "the case holds the FEC side but its HP sink has no stalls, so tready never drops");
  endfunction

  // Both soft-bit sinks hold tready low between two samples
  static task hold_fec(scv_env env, longint from_sample, longint to_sample);
    check_holdable(env);
    env.adc.wait_sample(from_sample);
    env.hp_sink.hold = 1;
    env.lp_sink.hold = 1;
    $display("%0t FEC side holds tready low", $time);
    env.adc.wait_sample(to_sample);
    env.hp_sink.hold = 0;
    env.lp_sink.hold = 0;
    $display("%0t FEC side releases tready", $time);
  endtask

  // Hold across a mode change: tready stays low from a sample until a symbol
  // of the new mode has been dropped at the full output buffer, and at least
  // a number of new-mode symbols have passed the monitor. The first new-mode
  // symbols are refused by their delivery verdicts and never reach the buffer,
  // so a fixed count of them does not make the buffer overflow. The hold ends
  // after 16 new-mode symbols in any case, and the checker then finds no
  // new-mode drop.
  static task hold_fec_into_mode(scv_env env, longint from_sample, int mode, int symbols);
    localparam int unsigned MAX_NEW_SYMBOLS = 16;
    longint unsigned first;
    int unsigned     drops_before;
    int unsigned     drops;
    bit              dropped;

    check_holdable(env);
    env.adc.wait_sample(from_sample);
    env.hp_sink.hold = 1;
    env.lp_sink.hold = 1;
    first = env.mon_check.mode_symbols[mode];
    $display("%0t FEC side holds tready low until a drop after %0d monitor symbols of mode %0d", $time,
             symbols, mode);

    // The first two new-mode symbols are always refused, and by the time they
    // have passed the monitor every old-mode symbol has met the buffer
    while (env.mon_check.mode_symbols[mode] < first + 2 && !env.adc.done) #(64 * CLK_PERIOD);
    env.apb.read("OUTBUF_DROPS", drops_before);
    dropped = 0;
    while (!env.adc.done && env.mon_check.mode_symbols[mode] < first + MAX_NEW_SYMBOLS
           && !(dropped && env.mon_check.mode_symbols[mode] >= first + symbols)) begin
      #(1024 * CLK_PERIOD);
      env.apb.read("OUTBUF_DROPS", drops);
      if (drops != drops_before) dropped = 1;
    end
    env.hp_sink.hold = 0;
    env.lp_sink.hold = 0;
    if (env.mon_check.mode_symbols[mode] < first + symbols)
      fail("chan", $sformatf("%0d monitor symbols of mode %0d by the end of the samples, %0d needed",
                             env.mon_check.mode_symbols[mode] - first, mode, symbols));
    else
      $display("%0t FEC side releases tready after %0d new-mode symbols, OUTBUF_DROPS %0d to %0d", $time,
               env.mon_check.mode_symbols[mode] - first, drops_before, drops);
  endtask

  // Re-synchronization once the first symbol has left on the HP port. The ADC
  // sample of the write goes to resync.txt, so that the checker can tell the
  // symbols of the second acquisition from those of the first.
  static task resync_after_first(scv_env env);
    localparam int unsigned CTRL_ENABLE_RESYNC = 32'h5;
    int fd;

    while (env.hp_check.total_symbols == 0 && !env.adc.done) #(256 * CLK_PERIOD);
    if (env.adc.done) begin
      fail("chan", "no symbol delivered before the end of the samples, so no re-synchronization");
      return;
    end
    env.apb.write("CTRL", CTRL_ENABLE_RESYNC);
    fd = $fopen({env.dir, "/resync.txt"}, "w");
    if (fd == 0) fail("chan", $sformatf("cannot write %s/resync.txt", env.dir));
    $fdisplay(fd, "sample %0d", env.adc.index);
    $fclose(fd);
    $display("%0t CTRL.RESYNC written at ADC sample %0d", $time, env.adc.index);
    env.forget_order();
    env.start_acquisition();
  endtask

  // Re-synchronization a share of a symbol period after the sequencer first
  // enters a state. The state is polled every 64 cycles, so the write lands up
  // to 64 cycles late. resync.txt gets the sample and cycle of the write, the
  // cycle the state was seen and the state read just before the write.
  static task resync_in_state(scv_env env, int unsigned state, int unsigned delay_pct);
    localparam int unsigned CTRL_ENABLE_RESYNC = 32'h5;
    localparam int unsigned POLL_CYCLES        = 64;
    int unsigned status;
    int unsigned period;
    longint      seen_at;
    int          fd;

    period = symbol_cycles(env.format.mode, env.format.guard);
    status = 0;
    while (fw_field("STATUS.STATE", status) != state && !env.adc.done) begin
      #(POLL_CYCLES * CLK_PERIOD);
      env.apb.read("STATUS", status);
    end
    if (env.adc.done) begin
      fail("chan", $sformatf("sequencer never in state %0d, so no re-synchronization", state));
      return;
    end
    seen_at = env.now();

    #((longint'(period) * delay_pct / 100) * CLK_PERIOD);
    env.apb.read("STATUS", status);
    env.apb.write("CTRL", CTRL_ENABLE_RESYNC);
    fd = $fopen({env.dir, "/resync.txt"}, "w");
    if (fd == 0) fail("chan", $sformatf("cannot write %s/resync.txt", env.dir));
    $fdisplay(fd, "sample %0d", env.adc.index);
    $fdisplay(fd, "cycle %0d", env.now());
    $fdisplay(fd, "seen %0d", seen_at);
    $fdisplay(fd, "state %0d", fw_field("STATUS.STATE", status));
    $fclose(fd);
    $display("%0t CTRL.RESYNC written at ADC sample %0d, %0d cycles after state %0d was seen, state %0d",
             $time, env.adc.index, env.now() - seen_at, state, fw_field("STATUS.STATE", status));
    env.forget_order();
    env.start_acquisition();
  endtask
endclass
