// Reference model of one FRER function, written from the interface specification and
// IEEE 802.1CB. The history is kept as the set of numbers taken inside the window, and the
// positions since the first frame as a plain count, so nothing here mirrors the bit vectors
// of the design.

typedef struct {
  bit pass;
  bit rogue;
  bit gen;
  bit [15:0] seq;
} verdict_t;

class frer_fn_model;

  // configuration
  bit [1:0] mode;
  bit indiv;
  bit noseq;
  bit latent_en;
  int hl;
  bit [2:0] paths;
  bit [15:0] reset_msec;
  bit [15:0] ldiff;
  bit [15:0] lperiod;
  bit [15:0] lreset;

  // state
  bit take_any;
  bit [15:0] recov;
  bit taken[bit [15:0]];
  int since;
  bit [15:0] remaining;
  bit [15:0] gen;
  int diff;
  bit [15:0] test_rem;
  bit [15:0] lrst_rem;
  bit [31:0] cnt[8];

  // cases seen, for the coverage summary
  int n_first, n_rogue, n_dup, n_late, n_new, n_tagless, n_lost, n_resets;

  function new();
    init();
  endfunction

  function void init();
    mode = 0;
    indiv = 0;
    noseq = 0;
    latent_en = 0;
    hl = 1;
    paths = 0;
    reset_msec = 0;
    ldiff = 0;
    lperiod = 0;
    lreset = 0;
    restart();
    test_rem = 0;
    lrst_rem = 0;
    for (int c = 0; c < 8; c++) cnt[c] = 0;
  endfunction

  function void recovery_reset();
    take_any = 1;
    recov = 16'hFFFF;
    taken.delete();
    since = 0;
  endfunction

  function void restart();
    recovery_reset();
    remaining = 0;
    gen = 0;
    diff = 0;
    test_rem = lperiod;
    lrst_rem = lreset;
  endfunction

  function int step();
    return (paths == 0) ? 0 : paths - 1;
  endfunction

  static function int signed16(bit [15:0] d);
    return d[15] ? int'(d) - 65536 : int'(d);
  endfunction

  function verdict_t frame(bit rtag, bit [15:0] seq, bit admitted);
    verdict_t v;
    int delta;
    v.pass = 1;
    v.rogue = 0;
    v.gen = 0;
    v.seq = 0;
    if (!admitted) return v;

    if (mode == 2'd1) begin
      if (!rtag) begin
        v.gen = 1;
        v.seq = gen;
        gen = gen + 16'd1;
      end
      return v;
    end
    if (mode != 2'd2) return v;

    if (!rtag) begin
      cnt[5]++;
      n_tagless++;
      if (!noseq) begin
        v.pass  = 0;
        v.rogue = 1;
      end
      return v;
    end

    if (take_any) begin
      take_any = 0;
      recov = seq;
      taken.delete();
      taken[seq] = 1;
      since = 1;
      remaining = reset_msec;
      cnt[0]++;
      diff += step();
      n_first++;
      return v;
    end

    delta = signed16(seq - recov);
    if (delta >= hl || delta <= -hl) begin
      cnt[3]++;
      if (indiv) remaining = reset_msec;
      v.pass  = 0;
      v.rogue = 1;
      n_rogue++;
      return v;
    end

    if (delta <= 0) begin
      if (taken.exists(seq)) begin
        cnt[1]++;
        diff -= 1;
        if (indiv) remaining = reset_msec;
        v.pass = 0;
        n_dup++;
      end else begin
        taken[seq] = 1;
        cnt[0]++;
        cnt[2]++;
        diff += step();
        remaining = reset_msec;
        n_late++;
      end
      return v;
    end

    // a new highest number: the oldest delta numbers leave the window
    for (int k = 1; k <= delta; k++) begin
      bit [15:0] n = recov - 16'(hl) + 16'(k);
      if (!taken.exists(n) && (hl - k) < since) begin
        cnt[4]++;
        n_lost++;
      end
      if (taken.exists(n)) taken.delete(n);
    end
    since = (since + delta > 1000) ? 1000 : since + delta;
    recov = seq;
    taken[seq] = 1;
    cnt[0]++;
    if (delta != 1) cnt[2]++;
    diff += step();
    remaining = reset_msec;
    n_new++;
    return v;
  endfunction

  // One millisecond tick; returns 1 when a latent error is found
  function bit tick();
    bit latent = 0;
    longint mag;
    if (mode == 2'd2 && !take_any && reset_msec != 0) begin
      if (remaining <= 1) begin
        recovery_reset();
        remaining = 0;
        cnt[6]++;
        n_resets++;
      end else begin
        remaining--;
      end
    end
    if (mode == 2'd2 && latent_en && paths >= 2) begin
      if (lperiod != 0) begin
        if (test_rem <= 1) begin
          test_rem = lperiod;
          mag = diff;
          if (mag < 0) mag = -mag;
          if (mag > ldiff) latent = 1;
        end else begin
          test_rem--;
        end
      end
      if (lreset != 0) begin
        if (lrst_rem <= 1) begin
          lrst_rem = lreset;
          diff = 0;
          cnt[7]++;
        end else begin
          lrst_rem--;
        end
      end
    end
    return latent;
  endfunction

  function bit [31:0] history();
    bit [31:0] h = 0;
    if (take_any) return 0;
    for (int i = 0; i < hl; i++) if (taken.exists(recov - 16'(i))) h[i] = 1;
    return h;
  endfunction

  function bit [31:0] read(int r);
    case (r)
      0: return {13'd0, paths, 2'd0, 6'(hl), 1'b0, latent_en, noseq, indiv, 2'd0, mode};
      1: return {16'd0, reset_msec};
      2: return {16'd0, ldiff};
      3: return {lreset, lperiod};
      4: return {15'd0, take_any, recov};
      5: return history();
      6: return {16'd0, gen};
      default: return 0;
    endcase
  endfunction

  function void write(int r, bit [31:0] d);
    case (r)
      0: begin
        int len = d[13:8];
        mode = d[1:0];
        indiv = d[4];
        noseq = d[5];
        latent_en = d[6];
        hl = (len == 0) ? 1 : (len > 32) ? 32 : len;
        paths = d[18:16];
        restart();
      end
      1: begin
        reset_msec = d[15:0];
        remaining  = d[15:0];
      end
      2: ldiff = d[15:0];
      3: begin
        lperiod  = d[15:0];
        lreset   = d[31:16];
        test_rem = lperiod;
        lrst_rem = lreset;
      end
      6: gen = d[15:0];
      7: begin
        if (d[0]) recovery_reset();
        if (d[1]) for (int c = 0; c < 8; c++) cnt[c] = 0;
      end
      default: ;
    endcase
  endfunction

endclass
