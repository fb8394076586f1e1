// Reference model of one port's gate schedule: lists, changes, time steps, the event stream,
// hold and the fit rule, worked out with absolute nanoseconds and divisions

typedef struct {
  longint base;
  longint cycle;
  int     len;
  int     ivl[64];
  int     gates[64];
  int     op[64];
  longint accept;
  int     always_open;
} gcl_list_t;

typedef struct {
  longint t;
  int     gates;
  int     op;
  bit     swap;
  int     lst;       // list of the epoch, -1 before the first
  longint cyc;       // start of its cycle
  int     idx;
} gcl_event_t;

localparam int OP_SET = 0;
localparam int OP_HOLD = 1;
localparam int OP_RELEASE = 2;

class gate_model;
  gcl_list_t  lists[$];
  gcl_event_t evq[$];  // evq[0] is the event in force at the model's time
  bit         hold_state;
  int         port;
  longint     byte_ns;
  longint     start_bytes;

  function new(int port_number);
    port = port_number;
    byte_ns = (port < 12) ? 800 : 8;
    start_bytes = (port < 12) ? 5 : 50;
    reset(0);
  endfunction

  // a set or offset of the clock, or reset: every gate opens and the lists are dropped
  function void reset(longint t);
    gcl_event_t idle;
    lists.delete();
    evq.delete();
    idle.t = t;
    idle.gates = 'hFF;
    idle.op = OP_SET;
    idle.swap = 0;
    idle.lst = -1;
    idle.cyc = t;
    idle.idx = 0;
    evq.push_back(idle);
    hold_state = 0;
  endfunction

  function longint offset_of(gcl_list_t l, int i);
    longint s = 0;
    for (int j = 0; j < i; j++) s += l.ivl[j];
    return s;
  endfunction

  // The event after ev, or t = -1 when nothing follows
  function gcl_event_t next_event(gcl_event_t ev);
    gcl_event_t n;
    gcl_list_t l, nl;
    bit have_next;
    longint s_next;
    n.t = -1;
    n.swap = 0;
    if (ev.lst < 0) begin
      if (lists.size() == 0) return n;
      nl = lists[0];
      n.t = nl.base;
      n.gates = nl.gates[0];
      n.op = nl.op[0];
      n.swap = 1;
      n.lst = 0;
      n.cyc = nl.base;
      n.idx = 0;
      return n;
    end
    l = lists[ev.lst];
    have_next = (ev.lst + 1 < lists.size());
    if (have_next) nl = lists[ev.lst+1];
    s_next = offset_of(l, ev.idx + 1);
    if (ev.idx + 1 < l.len && s_next < l.cycle) begin
      n.t = ev.cyc + s_next;
      n.cyc = ev.cyc;
      n.idx = ev.idx + 1;
    end else begin
      n.t = ev.cyc + l.cycle;
      n.cyc = n.t;
      n.idx = 0;
    end
    n.gates = l.gates[n.idx];
    n.op = l.op[n.idx];
    n.lst = ev.lst;
    if (have_next) begin
      // the change cuts the list at its base time, and a cycle that starts after the change
      // was accepted runs only if it ends by then
      if (n.t >= nl.base || (n.idx == 0 && n.t + l.cycle > nl.base && n.t > nl.accept)) begin
        n.t = nl.base;
        n.gates = nl.gates[0];
        n.op = nl.op[0];
        n.swap = 1;
        n.lst = ev.lst + 1;
        n.cyc = nl.base;
        n.idx = 0;
      end
    end
    return n;
  endfunction

  // keep enough events after the one in force
  function void refill(int want);
    gcl_event_t n;
    while (evq.size() < want) begin
      n = next_event(evq[evq.size()-1]);
      if (n.t < 0) break;
      evq.push_back(n);
    end
  endfunction

  // a new list is accepted: the stream after the event in force is made again
  function void accept(gcl_list_t l);
    gcl_event_t cur = evq[0];
    lists.push_back(l);
    evq.delete();
    evq.push_back(cur);
    refill(8);
  endfunction

  function bit fold_hold(bit h, gcl_event_t e);
    if (e.op == OP_HOLD) return 1;
    if (e.op == OP_RELEASE) return 0;
    if (e.swap) return 0;
    return h;
  endfunction

  // move the event in force up to time t
  function void advance(longint t);
    refill(8);
    while (evq.size() > 1 && evq[1].t <= t) begin
      hold_state = fold_hold(hold_state, evq[1]);
      void'(evq.pop_front());
      refill(8);
    end
  endfunction

  // index in evq of the event in force at t, t not before the model's time
  function int at(longint t);
    int i = 0;
    refill(12);
    while (i + 1 < evq.size() && evq[i+1].t <= t) begin
      i++;
      refill(i + 8);
    end
    return i;
  endfunction

  function int gates_at(longint t);
    return evq[at(t)].gates;
  endfunction

  function bit hold_state_at(longint t);
    bit h = hold_state;
    int n = at(t);
    for (int i = 1; i <= n; i++) h = fold_hold(h, evq[i]);
    return h;
  endfunction

  function longint hold_lead_ns(int add_frag);
    return (143 + 64 * add_frag + start_bytes) * byte_ns;
  endfunction

  // hold as the engine drives it: the state, or a SetAndHoldMAC event or an event that closes
  // a preemptable class among the next four (seen at t_win) within the lead of t_dist
  function bit hold_at(longint t_state, longint t_win, longint t_dist, int add_frag,
                       int pre_mask);
    int w = at(t_win);
    bit h = hold_state_at(t_state);
    for (int k = 1; k <= 4; k++) begin
      if (w + k < evq.size() &&
          (evq[w+k].op == OP_HOLD || (evq[w+k-1].gates & ~evq[w+k].gates & pre_mask) != 0) &&
          evq[w+k].t - t_dist <= hold_lead_ns(add_frag))
        h = 1;
    end
    return h;
  endfunction

  // gates open in every entry of a list
  function int always_of(gcl_list_t l);
    int m = 'hFF;
    for (int i = 0; i < l.len; i++) m &= l.gates[i];
    return m;
  endfunction

  // whether a change is pending at t
  function bit pending_at(longint t);
    foreach (lists[i]) if (lists[i].accept <= t && lists[i].base > t) return 1;
    return 0;
  endfunction

  // Fit rule: the close of class c among the next four events seen at t_win, against the
  // frame's need at t_dist. Returns 1 when the frame may start.
  function bit fit_at(longint t_win, longint t_dist, int c, int len, bit pre, bit active,
                      int add_frag, bit rtag);
    int w = at(t_win);
    gcl_event_t cur = evq[w];
    int swap_k = 0;
    bit open_before = 1;
    bit never;
    longint close_t;
    bit found = 0;
    bit close_hold = 0;
    longint need;
    refill(w + 6);
    for (int k = 1; k <= 4; k++) begin
      if (evq[w+k].swap && swap_k == 0) swap_k = k;
      if (swap_k == 0 && ((evq[w+k].gates >> c) & 1) == 0) open_before = 0;
    end
    if (!pending_at(t_win)) begin
      if (cur.lst < 0) never = 1;
      else never = (always_of(lists[cur.lst]) >> c) & 1;
    end else begin
      never = (swap_k != 0) && open_before && ((always_of(lists[evq[w+swap_k].lst]) >> c) & 1);
    end
    if (never) return 1;
    close_t = evq[w+4].t;
    for (int k = 1; k <= 4; k++) begin
      if (!found && ((evq[w+k].gates >> c) & 1) == 0) begin
        found = 1;
        close_t = evq[w+k].t;
        close_hold = (evq[w+k].op == OP_HOLD) || pre;
      end
    end
    // with preemption active an express frame may wait for a preemptable mPacket to reach a cut,
    // so it needs the hold lead in place of the start allowance, and a preemptable frame must
    // start before the hold that comes ahead of its close
    if (close_hold && pre && active) need = hold_lead_ns(add_frag) + start_bytes * byte_ns;
    else if (active && !pre) need = (len + 24 + (rtag ? 6 : 0)) * byte_ns + hold_lead_ns(add_frag);
    else need = (len + 24 + (rtag ? 6 : 0) + start_bytes) * byte_ns;
    return (close_t - t_dist) >= need;
  endfunction
endclass
