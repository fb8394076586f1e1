// R-TAG editor check: random frames with random stalls on both sides, against a byte model

module rtag_edit_check (
    input  logic clk,
    input  logic rst_n,
    input  logic start,
    output logic done,
    output int   errors,
    output int   frames
);

  logic       edit_insert = 0;
  logic       edit_remove = 0;
  logic [15:0] edit_seq = 0;
  logic       in_valid = 0;
  logic       in_ready;
  logic [7:0] in_data = 0;
  logic       in_first = 0;
  logic       in_last = 0;
  logic       in_fcs_gen = 0;
  logic [3:0] in_inport = 0;
  logic [10:0] in_len = 0;
  logic [10:0] out_len;
  logic       busy;
  logic       out_valid;
  logic       out_ready = 0;
  logic [7:0] out_data;
  logic       out_first;
  logic       out_last;
  logic       out_fcs_gen;
  logic [3:0] out_inport;

  icn_frer_rtag_edit dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .edit_insert(edit_insert),
      .edit_remove(edit_remove),
      .edit_seq   (edit_seq),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_data    (in_data),
      .in_first   (in_first),
      .in_last    (in_last),
      .in_fcs_gen (in_fcs_gen),
      .in_inport  (in_inport),
      .in_len     (in_len),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data),
      .out_first  (out_first),
      .out_last   (out_last),
      .out_fcs_gen(out_fcs_gen),
      .out_inport (out_inport),
      .out_len    (out_len),
      .busy       (busy)
  );

  bind icn_frer_rtag_edit icn_handshake_sva #(
      .WIDTH(26)
  ) u_out_sva (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (out_valid),
      .ready  (out_ready),
      .payload({out_data, out_first, out_last, out_fcs_gen, out_inport, out_len})
  );

  typedef struct {
    byte unsigned b[$];
    bit fcs_gen;
    bit [3:0] inport;
    int wire_len;
  } out_frame_t;

  out_frame_t exp_q[$];
  byte unsigned in_bytes[$];
  int in_pos = 0;
  bit in_open = 0;
  int in_pct = 100;
  int out_pct = 100;
  byte unsigned got[$];
  int n_insert = 0, n_remove = 0, n_strip = 0, n_tagged = 0;

  initial begin
    errors = 0;
    frames = 0;
    done = 0;
  end

  task automatic fail(string msg);
    errors++;
    $display("ERROR rtag edit t=%0t: %s", $time, msg);
  endtask

  // build one frame, its settings and the expected output
  task automatic make_frame();
    out_frame_t e;
    bit fcs_gen = $urandom_range(0, 1);
    int len = $urandom_range(0, 3) == 0 ? $urandom_range(56, 70) : $urandom_range(64, 1522);
    bit vlan_out = $urandom_range(0, 1);
    bit rtag_in = $urandom_range(0, 1);
    int mode = $urandom_range(0, 2);
    int p;
    // a frame that lost its VLAN tag upstream has 60 bytes or more on the wire
    if (!fcs_gen && len < 60) len += 4;
    in_bytes.delete();
    for (int i = 0; i < len; i++) in_bytes.push_back($urandom_range(0, 255));
    if (vlan_out) begin
      in_bytes[12] = 8'h81;
      in_bytes[13] = 8'h00;
    end else if (in_bytes[12] == 8'h81 && in_bytes[13] == 8'h00) begin
      in_bytes[13] = 8'h01;
    end
    p = vlan_out ? 16 : 12;
    if (rtag_in) begin
      in_bytes[p] = 8'hF1;
      in_bytes[p+1] = 8'hC1;
      in_bytes[p+2] = 8'h00;
      in_bytes[p+3] = 8'h00;
    end
    // a frame numbered here arrived without an R-TAG, and only a received one is removed
    edit_insert = (mode == 1) && !rtag_in;
    edit_remove = (mode == 2) && rtag_in;
    edit_seq = $urandom;
    in_fcs_gen = fcs_gen;
    in_inport = $urandom_range(0, 14);

    e.b = in_bytes;
    if ((edit_insert || edit_remove) && !in_fcs_gen) repeat (4) void'(e.b.pop_back());
    if (edit_insert) begin
      e.b.insert(p, edit_seq[7:0]);
      e.b.insert(p, edit_seq[15:8]);
      e.b.insert(p, 8'h00);
      e.b.insert(p, 8'h00);
      e.b.insert(p, 8'hC1);
      e.b.insert(p, 8'hF1);
    end
    if (edit_remove) repeat (6) e.b.delete(p);
    e.fcs_gen = edit_insert || edit_remove || in_fcs_gen;
    e.inport = in_inport;
    // the editor upstream reports its own wire length without padding
    in_len = in_bytes.size() + (in_fcs_gen ? 4 : 0);
    e.wire_len = in_len + (edit_insert ? 6 : 0) - (edit_remove ? 6 : 0);
    if (e.wire_len < 64) e.wire_len = 64;
    exp_q.push_back(e);
    if (edit_insert) n_insert++;
    if (edit_remove) n_remove++;
    if ((edit_insert || edit_remove) && !in_fcs_gen) n_strip++;
    if (vlan_out) n_tagged++;
  endtask

  // input driver: the settings hold from the first byte to the last
  always @(posedge clk) begin
    if (in_valid && in_ready) begin
      in_pos++;
      if (in_last) in_open = 0;
    end
    if (!(in_valid && !in_ready)) begin
      if (!in_open && start && frames + exp_q.size() < 400 && exp_q.size() < 2) begin
        make_frame();
        in_open = 1;
        in_pos = 0;
      end
      if (in_open && $urandom_range(0, 99) < in_pct) begin
        in_valid <= 1;
        in_data  <= in_bytes[in_pos];
        in_first <= (in_pos == 0);
        in_last  <= (in_pos == in_bytes.size() - 1);
      end else begin
        in_valid <= 0;
      end
    end
  end

  // output checker
  always @(posedge clk) begin
    out_ready <= ($urandom_range(0, 99) < out_pct);
    if (rst_n && out_valid && out_ready) begin
      if (out_first != (got.size() == 0)) fail("first flag");
      got.push_back(out_data);
      if (out_last) begin
        out_frame_t e;
        if (exp_q.size() == 0) fail("frame nobody sent");
        else begin
          e = exp_q.pop_front();
          if (got.size() != e.b.size())
            fail($sformatf("length %0d, expected %0d", got.size(), e.b.size()));
          else
            for (int i = 0; i < got.size(); i++)
              if (got[i] != e.b[i]) begin
                fail($sformatf("byte %0d is %02x, expected %02x", i, got[i], e.b[i]));
                break;
              end
          if (out_fcs_gen != e.fcs_gen || out_inport != e.inport) fail("fcs_gen or port");
          if (out_len != e.wire_len) fail($sformatf("wire length %0d, expected %0d", out_len, e.wire_len));
        end
        got.delete();
        frames++;
        // pace changes every 50 frames
        if (frames % 50 == 0) begin
          in_pct = $urandom_range(30, 100);
          out_pct = $urandom_range(20, 100);
        end
        if (frames == 400) begin
          done = 1;
          $display("rtag edit: %0d frames, %0d inserts, %0d removes, %0d FCS strips, %0d tagged",
                   frames, n_insert, n_remove, n_strip, n_tagged);
          if (n_insert < 50 || n_remove < 50 || n_strip < 40 || n_tagged < 100)
            fail("poor mix of edits");
        end
      end
    end
  end

endmodule
