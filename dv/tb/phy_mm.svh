// Link partner's merge sublayer transmit, included in mii_phy and gmii_phy (put_byte, end_burst)

  bit in_fragment;

  always @(negedge rx_rst_n) if (!in_fragment) tb_mm::ingress_reset(PORT);

  // Verify and respond go through the plain driver as bursts without SFD
  task automatic send_control(logic [7:0] smd);
    line_item item = new();
    item.no_sfd = 1;
    item.mm = MM_RAW;
    item.data = tb_mm::control_mpacket(smd);
    drive(item);
  endtask

  // A raw burst reaches the switch's merge sublayer as whatever its delimiter says
  function automatic void raw_done(line_item item, int flags);
    tb_mm::mpacket pk = tb_mm::parse(item.preamble, tb_mm::slice(item.data, 0, item.sent_bytes));
    line_item after_smd = new();
    pk.t_start = item.t_start;
    pk.lost = (flags & tb_model::LF_LOST) != 0 || item.garbage > 0;
    pk.rx_reset = (flags & tb_model::LF_RX_RESET) != 0;
    pk.rx_er = (flags & tb_model::LF_RX_ER) != 0;
    tb_mm::monitor::ingress(PORT, pk);

    after_smd.data = tb_mm::slice(item.data, 1, item.sent_bytes - 1);
    after_smd.sent_bytes = after_smd.data.size();
    after_smd.preamble = item.preamble;
    after_smd.t_start = item.t_start;
    after_smd.maybe_lost = item.maybe_lost;
    tb_model::rx_mpacket(PORT, after_smd, flags & ~tb_model::LF_NO_SFD, item.data[0]);
  endfunction

  function automatic bit listed(int value, int values[$]);
    foreach (values[i]) if (values[i] == value) return 1;
    return 0;
  endfunction

  // A preemption point is legal once the fragment has its minimum length and leaves at least 64
  // bytes of the frame
  function automatic bit cut_legal(line_item item, int start, int offset);
    return offset - start >= tb_mm::min_fragment(ag.mm_frag_size) && item.data.size() - offset >= 64;
  endfunction

  // Planned points are taken at the first legal byte at or after them; a waiting express frame
  // cuts at the first legal byte
  function automatic bit cut_here(line_item item, int start, int offset, ref int next_cut, input bit express);
    bit planned = next_cut < item.cuts.size() && offset >= item.cuts[next_cut];
    if (!cut_legal(item, start, offset) || !(planned || express)) return 0;
    while (next_cut < item.cuts.size() && item.cuts[next_cut] <= offset) next_cut++;
    return 1;
  endfunction

  task automatic drive_preempt(line_item item);
    tb_mm::mm_port mp = tb_mm::port_of(PORT);
    int n = item.data.size();
    int frame_count = mp.tx_frame_count;
    int offset = 0;
    int frag = 0;
    int next_cut = 0;
    int flags;
    bit abandon = 0;

    mp.tx_frame_count = (frame_count + 1) % 4;
    while (offset < n && !abandon) begin
      int start = offset;
      int fc = item.frame_code.exists(frag) ? item.frame_code[frag] : frame_count;
      int count = item.frag_code.exists(frag) ? item.frag_code[frag] : (frag - 1) % 4;
      octets_t head, body;
      tb_mm::mpacket pk;
      line_item scratch = new();
      logic [31:0] crc;

      if (frag == 0) head.push_back(tb_mm::SMD_S[fc]);
      else begin
        head.push_back(tb_mm::SMD_C[fc]);
        head.push_back(tb_mm::FRAG_CODE[count]);
      end

      // A lost fragment takes no line time
      if (listed(frag, item.drop_frag)) begin
        do offset++; while (offset < n && !cut_here(item, start, offset, next_cut, 0));
        debug($sformatf("port %0d: fragment %0d (bytes %0d to %0d) not sent", PORT, frag, start, offset - 1));
        frag++;
        continue;
      end

      in_fragment = 1;
      current = scratch;
      need_start = 1;
      rx_reset_seen = 0;
      core_down_seen = core_down;
      pk = new();
      pk.lost = !rx_rst_n;
      header_symbol = 0;
      header_er = 0;
      repeat (frag == 0 ? 7 : 6) header_byte(8'h55, frag == 0 ? item : no_faults);
      pk.t_start = start_time;
      foreach (head[i]) header_byte(head[i], frag == 0 ? item : no_faults);
      pk.rx_er = header_er;
      if (frag == 0) item.t_start = pk.t_start;

      while (offset < n) begin
        if (offset == item.stop_clk_at) begin
          ag.rx_hold = 1;
          #(item.stop_ns);
          ag.rx_hold = 0;
          if (item.end_after_stop) begin
            pk.timeout = 1;
            abandon = 1;
            break;
          end
        end
        if (offset == item.cut_at) begin
          abandon = 1;
          break;
        end
        put_byte(item.data[offset], offset == item.rx_er_at);
        if (offset == item.rx_er_at) pk.rx_er = 1;
        body.push_back(item.data[offset]);
        offset++;
        if (cut_here(item, start, offset, next_cut, ag.express.size() != 0)) break;
      end
      if (!abandon && offset < n) begin
        crc = tb_mm::mcrc_of(item.data, start, offset - start);
        if (listed(frag, item.bad_crc)) crc ^= 32'h0000_0100;
        for (int i = 0; i < 4; i++) begin
          put_byte(crc[8*i +: 8], 0);
          body.push_back(crc[8*i +: 8]);
        end
      end
      end_burst();
      item.t_last = $realtime;
      in_fragment = 0;

      pk.kind = frag == 0 ? tb_mm::PK_START : tb_mm::PK_CONT;
      pk.frame_count = fc;
      pk.frag_count = count;
      pk.preamble = frag == 0 ? 7 : 6;
      pk.body = body;
      pk.burst_bytes = pk.preamble + head.size() + body.size();
      pk.rx_reset = rx_reset_seen;
      pk.lost |= core_down_seen || core_down;
      pk.t_end = $realtime;
      if (scratch.maybe_lost && !pk.lost)
        fail($sformatf("test set-up: port %0d fragment %0d started inside a receive recovery window", PORT, frag));
      debug($sformatf("port %0d: fragment %0d fc %0d count %0d, %0d bytes", PORT, frag, fc, count, body.size()));
      tb_mm::monitor::ingress(PORT, pk);

      scratch.data = {tb_mm::slice(head, 1, head.size() - 1), body};
      scratch.sent_bytes = scratch.data.size();
      scratch.preamble = pk.preamble;
      scratch.t_start = pk.t_start;
      if (pk.lost) flags = tb_model::LF_LOST;
      else begin
        flags = 0;
        if (pk.rx_reset) flags |= tb_model::LF_RX_RESET;
        if (pk.rx_er) flags |= tb_model::LF_RX_ER;
        if (pk.timeout && PORT < NUM_SPUR) flags |= tb_model::LF_TIMEOUT;
      end
      tb_model::rx_mpacket(PORT, scratch, flags, head[0]);
      item.fragments++;
      frag++;
      wait_gap(item.ipg);

      // Express frames waiting go between the fragments
      if (offset < n && !abandon)
        while (ag.express.size() != 0) begin
          line_item express = ag.express.pop_front();
          drive(express);
          express.done = 1;
          ag.queued--;
        end
    end
    item.sent_bytes = offset;
  endtask
