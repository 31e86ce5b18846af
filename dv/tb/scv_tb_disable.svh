// Disables during the integer search, each followed by a table write of the configured mode

function bit scv_env::is_disable_case();
  scv_keyval run_file;
  if (dir == "") return 0;
  run_file = new({dir, "/run.txt"});
  return run_file.get_or("disables", 0) != 0;
endfunction

// Every disable must leave the tables free. Each acquisition starts from a
// processing reset, so CYCLES reads 0 until the first window has drained. Its
// first value then gives the end of the second window, a symbol period after
// the first, and the time a window takes from its end to the end of its drain.
// Disable k of n comes after the end of the second window by a share of that
// time, stepped from disable_from_pct to disable_to_pct, so the disables sweep
// the FFT and postsync passes of a window that the framer took before them.
task scv_env::run_disable_case();
  localparam int unsigned STATE_IDLE       = 0;
  localparam int unsigned STATE_INT_SEARCH = 4;
  localparam int unsigned CMAP_REF         = 32'h40;
  localparam int unsigned FIRST_INDEX      = 100;
  localparam int unsigned POLL_CYCLES      = 64;
  localparam int unsigned FREE_POLL_CYCLES = 256;
  localparam int unsigned LAST_SYMBOLS     = 2;

  int unsigned period;
  int unsigned first_bound;
  int unsigned free_bound;
  int          disables;
  int          from_pct;
  int          to_pct;
  int          in_search;
  longint      samples;
  real         share;
  int unsigned status;
  int unsigned first_cycles;
  int unsigned cycles_at_disable;
  int unsigned later_cycles;
  int unsigned state;
  int unsigned first_state;
  longint      enabled_at;
  longint      window_end;
  longint      disable_at;
  longint      disabled_at;
  bit          free;
  int unsigned index;
  int unsigned original;
  int unsigned addr;
  int unsigned rdata;
  bit          err;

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
  samples  = run_info.get("samples");
  disables = run_info.get("disables");
  from_pct = run_info.get("disable_from_pct");
  to_pct   = run_info.get("disable_to_pct");
  if (error_count != 0) abort("case files incomplete");
  if (format.blind || format.mode != 0)
    abort("the case needs the 2K mode configured, because it writes the 2K carrier map");

  build_ports(0, 0, 0, dir);
  add_format(format);
  load_carrier_map({dir, "/tables.txt"});
  adc.open(dir, samples, settings.get("input_zif") != 0);
  if (error_count != 0) abort("case files incomplete");

  // The last window that the framer took before a disable ends a period after
  // it at the latest, and its drain follows within the cycle budget of 85 % of
  // a period, so the tables must be free two periods after the disable. No
  // symbol reaches the deinterleaver during the integer search.
  period       = symbol_cycles(format.mode, format.guard);
  symbol_bound = period;
  first_bound  = 10 * period;
  free_bound   = 2 * period;
  cycle_limit  = samples * CLK_PER_ADC + 1_000_000 + 16 * longint'(period);
  $display("%s: %s, %0d disables from %0d %% to %0d %% of a window's processing", test_name,
           format.describe(), disables, from_pct, to_pct);

  start_background();
  initial_reset();
  if (fw_load_tables({dir, "/tables.txt"}, 97) <= 0) abort("tables.txt missing or malformed");
  apb.run_posted();
  adc.playing = 1;

  in_search = 0;
  for (int k = 0; k < disables; k++) begin
    share = real'(from_pct) + real'(to_pct - from_pct) * real'(2 * k + 1) / real'(2 * disables);

    // Reset, configure, enable and wait for the first window's drain
    if (k > 0) core_reset(4);
    if (fw_configure({dir, "/config.txt"}) != 0) abort("config.txt missing or malformed");
    apb.run_posted();
    commit_and_wait(4096 + 512);
    void'(fw_check_active({dir, "/config.txt"}));
    fw_enable(0);
    apb.run_posted();
    enabled = 1;
    enabled_at = now();
    first_cycles = 0;
    while (first_cycles == 0 && now() - enabled_at < first_bound) begin
      #(POLL_CYCLES * CLK_PERIOD);
      apb.read("CYCLES", first_cycles);
    end
    apb.read("STATUS", status);
    first_state = fw_field("STATUS.STATE", status);
    if (first_cycles == 0) begin
      fail("disable", $sformatf("disable %0d: no window drained within %0d cycles of the enable",
                                k, first_bound));
      fw_disable();
      apb.run_posted();
      enabled = 0;
      continue;
    end

    // Disable at the chosen share of the second window's processing
    window_end = now() - first_cycles + period;
    disable_at = window_end + longint'(share / 100.0 * real'(first_cycles));
    if (disable_at < now() + 16) begin
      fail("disable", $sformatf("disable %0d: cycle %0d had passed when the first window drained",
                                k, disable_at));
      disable_at = now() + 16;
    end
    #((disable_at - 12 - now()) * CLK_PERIOD);
    apb.read("CYCLES", cycles_at_disable);
    apb.read("STATUS", status);
    state = fw_field("STATUS.STATE", status);
    if (state == STATE_INT_SEARCH) in_search++;
    disabled_at = now();
    fw_disable();
    apb.run_posted();
    enabled = 0;

    // The tables must be free within the bound
    free = 0;
    while (!free && now() - disabled_at < free_bound) begin
      #(FREE_POLL_CYCLES * CLK_PERIOD);
      apb.read("STATUS", status);
      free = fw_field("STATUS.TABLES_FREE", status);
    end
    apb.read("CYCLES", later_cycles);
    $display("%0t %s", $time,
             $sformatf({"disable %0d at %0.1f %% of %0d cycles after the second window's end, ",
                        "state %0d (%0d when the first window drained), %s, CYCLES %0d before, ",
                        "%0d after"}, k, share, first_cycles, state, first_state,
                       free ? $sformatf("TABLES_FREE after %0d cycles", now() - disabled_at)
                            : "TABLES_FREE still 0", cycles_at_disable, later_cycles));
    if (!free)
      fail("tables", $sformatf({"disable %0d in state %0d: STATUS.TABLES_FREE still 0 %0d cycles ",
                                "(two symbol periods) after the disable, STATUS 0x%08h"},
                               k, state, now() - disabled_at, status));
    if (fw_field("STATUS.STATE", status) != STATE_IDLE)
      fail("disable", $sformatf("disable %0d: sequencer state %0d after the disable, expected idle",
                                k, fw_field("STATUS.STATE", status)));

    // A 2K carrier-map word must be accepted and read back, then put back
    index    = FIRST_INDEX + k;
    original = mon_check.carrier_map[0][index];
    addr     = fw_table_addr("cmap", "2k", index);
    apb.access(1, addr, original ^ CMAP_REF, 4'hF, rdata, err);
    if (err) begin
      fail("tables", $sformatf("disable %0d: write of 2K carrier map entry %0d answered pslverr", k,
                               index));
      continue;
    end
    apb.access(0, addr, 0, 0, rdata, err);
    if (err || rdata != (original ^ CMAP_REF))
      fail("tables", $sformatf({"disable %0d: 2K carrier map entry %0d reads 0x%08h ",
                                "(pslverr %0d), written 0x%08h"},
                               k, index, rdata, err, original ^ CMAP_REF));
    apb.access(1, addr, original, 4'hF, rdata, err);
    apb.access(0, addr, 0, 0, rdata, err);
    if (err || rdata != original)
      fail("tables", $sformatf({"disable %0d: 2K carrier map entry %0d reads 0x%08h after its ",
                                "original 0x%08h was written back"}, k, index, rdata, original));
  end

  $display("%s: %0d of %0d disables in the integer search", test_name, in_search, disables);
  if (in_search != disables)
    fail("disable", $sformatf("%0d of %0d disables came outside the integer search (state %0d)",
                              disables - in_search, disables, STATE_INT_SEARCH));

  // The acquisition after the last disable starts without a reset and must
  // deliver whole symbols in order within the bound of the model cases
  tps_fd = $fopen({dir, "/tps.txt"}, "w");
  acq_bound = (2 * 14 + settings.get_or("loss", 4)) * period;
  forget_order();
  fw_enable(0);
  apb.run_posted();
  enabled     = 1;
  poll_enable = 1;
  start_acquisition();
  while (hp_check.total_symbols < LAST_SYMBOLS && now() - acq_start <= acq_bound)
    #(1024 * CLK_PERIOD);
  if (hp_check.total_symbols < LAST_SYMBOLS)
    fail("disable", $sformatf({"%0d whole symbols on the HP port within %0d cycles of the ",
                               "enable after the last disable"}, hp_check.total_symbols,
                              acq_bound));
  else
    $display("%0t %0d symbols delivered %0.1f periods after the enable that followed the %s",
             $time, hp_check.total_symbols, real'(now() - acq_start) / real'(period),
             "last disable");
  drain_and_report(dir);
  finish();
endtask
