// Timed model cases: symbol times on the HP port and the sequencer trace

// Passes every beat on and writes one line per HP symbol when its last beat
// leaves: symbol count, cycle of the first and of the last beat, beats.
class scv_timed_listener extends scv_beat_listener;
  scv_beat_listener inner;
  int               fd;
  bit               open_packet;
  longint           first_cycle;
  int               beats;

  function new(scv_beat_listener inner, string path);
    this.inner  = inner;
    open_packet = 0;
    beats       = 0;
    fd          = $fopen(path, "w");
    if (fd == 0) fail("timed", $sformatf("cannot write %s", path));
  endfunction

  virtual function void beat(axis_beat_t item);
    inner.beat(item);
    if (!open_packet) begin
      open_packet = 1;
      first_cycle = item.cycle;
      beats       = 0;
    end
    beats++;
    if (item.tlast) begin
      $fdisplay(fd, "%0d %0d %0d %0d", item.tuser[15:0], first_cycle, item.cycle, beats);
      $fflush(fd);
      open_packet = 0;
    end
  endfunction
endclass

function bit scv_env::is_timed_case();
  scv_keyval run_file;
  if (dir == "") return 0;
  run_file = new({dir, "/run.txt"});
  return run_file.get_or("timed", 0) != 0;
endfunction

// The model case as usual, with the HP listener wrapped and STATUS and
// IRQ_STATUS logged with their cycle whenever they change. The TPS-empty bit
// is left out of the comparison because it follows every symbol.
task scv_env::run_sync_case();
  scv_keyval run_file = new({dir, "/run.txt"});
  int        trace_fd = $fopen({dir, "/trace.txt"}, "w");
  if (trace_fd == 0) abort($sformatf("cannot write %s/trace.txt", dir));
  adc.afc_settle = run_file.get_or("afc_settle", 0);
  fork
    begin
      scv_timed_listener timed;
      int unsigned       status;
      int unsigned       irq_status;
      int unsigned       rate;
      int unsigned       last_status = 32'hFFFF_FFFF;
      int unsigned       last_irq    = 32'hFFFF_FFFF;
      int unsigned       last_rate   = 32'hFFFF_FFFF;
      bit                rate_log    = run_file.get_or("rate_log", 0) != 0;
      int                rate_fd     = 0;
      while (hp_mon == null) #(CLK_PERIOD);
      timed = new(hp_check, {dir, "/hp_times.txt"});
      hp_mon.listener = timed;
      while (!adc.playing) #(CLK_PERIOD);
      $fdisplay(trace_fd, "first_sample %0d", now());
      if (rate_log) begin
        rate_fd = $fopen({dir, "/rate.txt"}, "w");
        if (rate_fd == 0) fail("timed", $sformatf("cannot write %s/rate.txt", dir));
      end
      forever begin
        #(1024 * CLK_PERIOD);
        if (!poll_enable) continue;
        apb.read("STATUS", status);
        apb.read("IRQ_STATUS", irq_status);
        status &= ~32'h800;
        irq_status &= 32'hFF;
        if (status != last_status || irq_status != last_irq) begin
          $fdisplay(trace_fd, "%0d %0d %0d", now(), status, irq_status);
          $fflush(trace_fd);
          last_status = status;
          last_irq    = irq_status;
        end

        // RATE as cycle and raw word whenever it changes
        if (rate_fd != 0) begin
          apb.read("RATE", rate);
          if (rate != last_rate) begin
            $fdisplay(rate_fd, "%0d %0d", now(), rate);
            $fflush(rate_fd);
            last_rate = rate;
          end
        end
      end
    end
    // With +acq_log, STATUS, FREQ, RATE and INT_OFFSET every 256 cycles into
    // acq_regs.txt whenever one of them changes. It is off by default, because
    // its reads move the other polls by a few cycles.
    if ($test$plusargs("acq_log")) begin
      int          acq_fd;
      int unsigned words[4];
      int unsigned last[4] = '{default: 32'hFFFF_FFFF};
      string       names[4] = '{"STATUS", "FREQ", "RATE", "INT_OFFSET"};
      acq_fd = $fopen({dir, "/acq_regs.txt"}, "w");
      if (acq_fd == 0) abort($sformatf("cannot write %s/acq_regs.txt", dir));
      while (!adc.playing) #(CLK_PERIOD);
      forever begin
        #(256 * CLK_PERIOD);
        if (!poll_enable) continue;
        foreach (names[i]) apb.read(names[i], words[i]);
        words[0] &= ~32'h800;
        if (words != last) begin
          $fdisplay(acq_fd, "%0d %0d %0d %0d %0d", now(), words[0], int'(words[1]), int'(words[2]),
                    int'(words[3]));
          $fflush(acq_fd);
          last = words;
        end
      end
    end
  join_none
  run_model_case();
endtask
