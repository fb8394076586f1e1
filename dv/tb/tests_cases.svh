// Replay of the generated stimulus cases of tb_env

  string  case_root;
  string  case_names[$];

  // Stimulus of the case being replayed
  line_item case_items[NUM_PORTS][$];
  longint   case_times[NUM_PORTS][$];
  octets_t  host_frames_of_case[$];
  logic [14:0] host_masks[$];
  int       host_classes[$];
  longint   host_times[$];
  logic [15:0] timed_addrs[$];
  logic [31:0] timed_data[$];
  longint   timed_times[$];
  longint   case_run_ns, case_drain_ns;
  int       feeders;

  function void split_names(string list);
    int start = 0;
    for (int i = 0; i <= list.len(); i++)
      if (i == list.len() || list[i] == ",") begin
        if (i > start) case_names.push_back(list.substr(start, i - 1));
        start = i + 1;
      end
  endfunction

  // Lines of a text file without comments and blank lines; 0 when it cannot be opened
  function bit read_lines(string path, ref string lines[$]);
    int fd = $fopen(path, "r");
    string line;
    lines.delete();
    if (fd == 0) return 0;
    while ($fgets(line, fd) != 0) begin
      while (line.len() > 0 && (line[line.len() - 1] == "\n" || line[line.len() - 1] == "\r"))
        line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#") continue;
      lines.push_back(line);
    end
    $fclose(fd);
    return 1;
  endfunction

  // Frames of a pcap file with their record times; 0 on a missing or damaged file
  function bit read_pcap(string path, ref octets_t frames[$], ref longint times[$]);
    int handle = icn_model_pkg::icn_pcap_open(path, 0);
    int length;
    longint t_ps;
    frames.delete();
    times.delete();
    if (handle < 0) return 0;
    forever begin
      octets_t data;
      length = icn_model_pkg::icn_pcap_read_sv(handle, tb_model::read_buffer, t_ps);
      if (length == 0) break;
      if (length < 0 || length > tb_model::MAX_BYTES) begin
        void'(icn_model_pkg::icn_pcap_close(handle));
        return 0;
      end
      for (int i = 0; i < length; i++) data.push_back(tb_model::read_buffer[i]);
      frames.push_back(data);
      times.push_back(t_ps);
    end
    void'(icn_model_pkg::icn_pcap_close(handle));
    return 1;
  endfunction

  function bit file_exists(string path);
    int fd = $fopen(path, "r");
    if (fd == 0) return 0;
    $fclose(fd);
    return 1;
  endfunction

  // Turns the generator's line flags into PHY model settings
  function line_item item_of_flags(int port, octets_t data, int flags);
    line_item item = item_of(data);
    int known = tb_model::LF_RX_ER | tb_model::LF_DRIBBLE | tb_model::LF_TIMEOUT | 'hFF00;
    if (flags & ~known) fail($sformatf("port %0d: line flags %0x cannot be driven", port, flags));
    if (flags & 'hFF00) item.preamble = (flags >> tb_model::LF_PRE_SHIFT) & 'hFF;
    if (flags & tb_model::LF_RX_ER) item.rx_er_at = data.size() / 2;
    if (flags & tb_model::LF_DRIBBLE) begin
      if (port >= NUM_SPUR) fail($sformatf("port %0d: a dribble nibble needs an MII line", port));
      item.odd_nibble = 1;
    end

    // The data is what was sent before the line stopped. A spare byte gives the driver a place
    // to stop the receive clock, and it is never sent.
    if (flags & tb_model::LF_TIMEOUT) begin
      item.stop_clk_at = data.size();
      item.data.push_back(8'h00);
      item.stop_ns = 10000.0;
      item.flags = tb_model::LF_TIMEOUT;
    end
    return item;
  endfunction

  // Reads one case folder; 0 when a file is missing or damaged or the case has no frames
  function bit load_case(string dir);
    string lines[$], key, text, when;
    longint value;
    int frames = 0;
    octets_t data[$];
    longint times[$];

    case_run_ns = -1;
    case_drain_ns = 500000;
    if (!read_lines({dir, "/case.tsv"}, lines)) begin
      fail($sformatf("case folder %s has no case.tsv", dir));
      return 0;
    end
    foreach (lines[i])
      if ($sscanf(lines[i], "%s %d", key, value) == 2) begin
        if (key == "run_ns") case_run_ns = value;
        if (key == "drain_ns") case_drain_ns = value;
      end
    if (case_run_ns < 0) begin
      fail($sformatf("%s/case.tsv gives no run_ns", dir));
      return 0;
    end

    timed_addrs.delete();
    timed_data.delete();
    timed_times.delete();
    if (!read_lines({dir, "/config.tsv"}, lines)) begin
      fail($sformatf("case folder %s has no config.tsv", dir));
      return 0;
    end
    foreach (lines[i]) begin
      logic [15:0] addr;
      logic [31:0] word;
      if ($sscanf(lines[i], "%s %h %h", when, addr, word) != 3) begin
        fail($sformatf("%s/config.tsv: bad line '%s'", dir, lines[i]));
        return 0;
      end
      timed_addrs.push_back(addr);
      timed_data.push_back(word);
      timed_times.push_back(when == "setup" ? -1 : longint'(when.atoi()));
    end

    for (int p = 0; p < NUM_PORTS - 1; p++) begin
      string base = $sformatf("%s/rx_p%02d", dir, p);
      case_items[p].delete();
      case_times[p].delete();
      if (!file_exists({base, ".pcap"})) continue;
      if (!read_pcap({base, ".pcap"}, data, times) || !read_lines({base, ".tsv"}, lines)) begin
        fail($sformatf("%s.pcap or its .tsv cannot be read", base));
        return 0;
      end
      if (lines.size() != data.size()) begin
        fail($sformatf("%s.tsv has %0d lines for %0d frames", base, lines.size(), data.size()));
        return 0;
      end
      foreach (data[i]) begin
        int index, flags;
        if ($sscanf(lines[i], "%d %h", index, flags) != 2 || index != i) begin
          fail($sformatf("%s.tsv: bad line '%s'", base, lines[i]));
          return 0;
        end
        case_items[p].push_back(item_of_flags(p, data[i], flags));
        case_times[p].push_back(times[i]);
        frames++;
      end
    end

    host_frames_of_case.delete();
    host_masks.delete();
    host_classes.delete();
    host_times.delete();
    if (file_exists({dir, "/host_tx.pcap"})) begin
      if (!read_pcap({dir, "/host_tx.pcap"}, data, times) || !read_lines({dir, "/host_tx.tsv"}, lines) ||
          lines.size() != data.size()) begin
        fail($sformatf("%s/host_tx.pcap or its .tsv cannot be read", dir));
        return 0;
      end
      foreach (data[i]) begin
        int index, class_index;
        logic [14:0] mask;
        if ($sscanf(lines[i], "%d %h %d", index, mask, class_index) != 3 || index != i) begin
          fail($sformatf("%s/host_tx.tsv: bad line '%s'", dir, lines[i]));
          return 0;
        end
        host_frames_of_case.push_back(data[i]);
        host_masks.push_back(mask);
        host_classes.push_back(class_index);
        host_times.push_back(times[i]);
        frames++;
      end
    end

    if (frames == 0) begin
      fail($sformatf("case folder %s holds no frames", dir));
      return 0;
    end
    return 1;
  endfunction

  task wait_until(realtime t);
    if (t > $realtime) #(t - $realtime);
  endtask

  // Record times are earliest starts, the driver adds the gap after a frame still running
  task feed_port(int port, realtime t0);
    for (int i = 0; i < case_items[port].size(); i++) begin
      wait_until(t0 + real'(case_times[port][i]) / 1000.0);
      send_item(port, case_items[port][i]);
    end
    feeders--;
  endtask

  task feed_host(realtime t0);
    bit err;
    foreach (host_frames_of_case[i]) begin
      wait_until(t0 + real'(host_times[i]) / 1000.0);
      host_inject(host_frames_of_case[i], host_masks[i], host_classes[i], err);
      if (err) fail($sformatf("host injection %0d refused with pslverr", i));
    end
    feeders--;
  endtask

  task feed_writes(realtime t0);
    foreach (timed_addrs[i]) begin
      if (timed_times[i] < 0) continue;
      wait_until(t0 + real'(timed_times[i]));
      wr(timed_addrs[i], timed_data[i]);
    end
    feeders--;
  endtask

  // An FDB command must finish before the next one, or it is refused
  task setup_writes();
    logic [31:0] status;
    foreach (timed_addrs[i]) begin
      if (timed_times[i] >= 0) continue;
      wr(timed_addrs[i], timed_data[i]);
      if (timed_addrs[i] == fdb_reg(ICN_REG_FDB_CMD)) fdb_wait(status);
    end
  endtask

  // Every case starts from power-on, with its own captures and model run
  task restart(string out_dir);
    host_poll = 0;
    while (apb.busy) @(negedge vif.clk_core);
    tb_model::suspend();
    power_on();
    tb_model::resume(out_dir);
    host_poll = 1;
  endtask

  task replay_case(string name);
    string dir = {case_root, "/", name};
    realtime t0;
    int errors_before = errors;

    note($sformatf("case %s", name));
    if (!load_case(dir)) return;
    restart(name);
    setup_writes();

    // Traffic
    t0 = $realtime;
    feeders = NUM_PORTS + 1;
    for (int p = 0; p < NUM_PORTS - 1; p++) begin
      automatic int port = p;
      fork
        feed_port(port, t0);
      join_none
    end
    fork
      feed_host(t0);
      feed_writes(t0);
    join_none
    while (feeders > 0) #1000;

    // Drain and reconcile
    drain(real'(case_run_ns + case_drain_ns) / 1000.0);
    tb_model::settle();
    check_counters();
    if (tb_model::report_run({name, "/expect.tsv"}) != 0 || errors != errors_before)
      note($sformatf("case %s failed", name));
  endtask

  task test_cases();
    string list;
    if (!$value$plusargs("cases=%s", case_root)) fail("no +cases=<folder> given");
    if (!$value$plusargs("case_names=%s", list)) fail("no +case_names=<list> given");
    split_names(list);
    if (case_names.size() == 0) fail("no case to replay");
    foreach (case_names[i]) replay_case(case_names[i]);
  endtask
