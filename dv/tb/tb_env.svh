// Handles of every model, frame capture and the end of a test
class tb_env;
  static tb_memory mem[2];
  static tb_fw fw[2];
  static tb_mac_ctrl mac[2];
  static tb_fabric fabric;
  static tb_sys sys;
  static tb_pcap pcap[2];
  static tb_frame frames[2][2][$];
  static bit keep_frames = 1;
  static string test_name = "none";
  static string pcap_dir = "build/test";
  static bit [63:0] seed;
  static bit initialized;

  // Models are made here; the nodes hand in their interfaces later
  static function void init();
    int unsigned seed_low;
    int unsigned seed_high;
    if (initialized) begin
      return;
    end
    initialized = 1;
    seed_low = $urandom;
    seed_high = $urandom;
    seed = {32'(seed_high), 32'(seed_low)};
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("PCAP_DIR=%s", pcap_dir));
    fabric = new(seed ^ 64'hFAB);
    for (int engine = 0; engine < 2; engine++) begin
      mem[engine] = new(engine, seed ^ (64'h3E30 + 64'(engine)));
      mac[engine] = new(engine, seed ^ (64'h3AC0 + 64'(engine)));
      pcap[engine] = new();
    end
    if ($test$plusargs("NO_PCAP")) begin
      return;
    end
    for (int engine = 0; engine < 2; engine++) begin
      string path = $sformatf("%s/%s_%s.pcap", pcap_dir, test_name, engine == 0 ? "A" : "B");
      if (!pcap[engine].open(path)) begin
        tb_hooks::error($sformatf("cannot open %s", path));
      end
    end
  endfunction

  // Every frame at a MAC: stored, written to the pcap, checked and passed to the scoreboard.
  // Frames leaving an engine must be well formed; frames into one must carry a good CRC unless
  // the fabric corrupted them on purpose.
  static function void capture(tb_frame captured);
    string fault;
    if (keep_frames) begin
      frames[captured.engine][captured.dir].push_back(captured);
    end
    pcap[captured.engine].write(captured);
    if (captured.dir == TB_DIR_TX) begin
      fault = captured.format_fault();
      tb_hooks::check(fault == "", $sformatf("engine %s sent a bad frame (%s): %s",
                                             engine_name(captured.engine), fault,
                                             captured.describe()));
    end else if (!captured.corrupted && captured.has_transport()) begin
      tb_hooks::check(captured.crc_ok(), $sformatf("engine %s received a bad CRC: %s",
                                                   engine_name(captured.engine),
                                                   captured.describe()));
    end
    tb_hooks::frame(captured.engine, captured.dir, captured);
  endfunction

  static function string engine_name(int engine);
    return engine == 0 ? "A" : "B";
  endfunction

  static function void error(string message);
    tb_hooks::error(message);
  endfunction

  static function void check(bit condition, string message);
    tb_hooks::check(condition, message);
  endfunction

  // Closes the captures, has the framing of each checked, and prints the verdict
  static function void finish();
    int status;
    string command;
    for (int engine = 0; engine < 2; engine++) begin
      pcap[engine].close();
    end
    if (!$test$plusargs("NO_PCAP")) begin
      for (int engine = 0; engine < 2; engine++) begin
        if (pcap[engine].frames == 0) begin
          continue;
        end
        command = $sformatf("bash dv/scripts/check_pcap.sh %s", pcap[engine].path);
        status = $system(command);
        tb_hooks::check(status == 0, $sformatf("frame check of %s failed (status %0d)",
                                               pcap[engine].path, status));
      end
    end
    $display("checks %0d, errors %0d", tb_hooks::checks, tb_hooks::errors);
    if (tb_hooks::errors == 0 && tb_hooks::checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  endfunction
endclass
