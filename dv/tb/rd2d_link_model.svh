typedef enum int {
  MC_AW,
  MC_W,
  MC_AR,
  MC_B,
  MC_R,
  MC_S,
  MC_COUNT
} model_chan_e;

localparam int MODEL_W = $bits(w_beat_t);

// tag names the request an entry belongs to (its own serial for AW and AR),
// seq is the beat of a read or the place of a stream beat within its TDEST
typedef struct {
  logic [MODEL_W-1:0] payload;
  realtime at;
  bit stale;
  int tag;
  int seq;
  int packet;
} model_entry_t;

// Each channel of each direction is one queue, delivered once and in order at
// the partner's port. A link reset loses a suffix of what was accepted before
// it, together with whatever was accepted before the new link came up. The
// model therefore allows one gap per channel and reset, made only of such
// entries, and closes it at the first delivery accepted after the reset.
class rd2d_link_model;
  model_entry_t q[MC_COUNT][DIES][$];
  int serial[MC_COUNT][DIES];
  int resets = 0;
  realtime reset_at = -1.0;
  realtime cut_end = -1.0;
  bit gap_allowed[MC_COUNT][DIES];

  function new();
    foreach (serial[c, d]) begin
      serial[c][d] = 0;
      gap_allowed[c][d] = 1'b0;
    end
  endfunction

  function int partner(int die);
    return 1 - die;
  endfunction

  function int push(model_chan_e chan, int source, logic [MODEL_W-1:0] payload, bit stale = 1'b0, int tag = -1,
                    int seq = 0, int packet = 0);
    int own = serial[chan][source]++;
    q[chan][source].push_back('{payload, $realtime, stale, tag < 0 ? own : tag, seq, packet});
    return own;
  endfunction

  function void link_reset();
    resets++;
    reset_at = $realtime;
    cut_end  = 1.0e30;
    foreach (gap_allowed[c, d]) gap_allowed[c][d] = 1'b1;
  endfunction

  function void link_up();
    if (reset_at >= 0.0) cut_end = $realtime;
  endfunction

  function int epoch(realtime at);
    return at < reset_at ? resets - 1 : resets;
  endfunction

  function bit old(model_entry_t entry);
    return entry.stale || (reset_at >= 0.0 && entry.at < cut_end);
  endfunction

  // index of the entry a delivery matches, or -1 if none can match
  function int match(model_chan_e chan, int source, logic [MODEL_W-1:0] payload);
    if (q[chan][source].size() == 0) return -1;
    if (q[chan][source][0].payload === payload) return 0;
    if (!gap_allowed[chan][source]) return -1;
    for (int i = 0; i < q[chan][source].size(); i++) begin
      if (q[chan][source][i].payload === payload) return q[chan][source][i].at >= reset_at ? i : -1;
      if (!old(q[chan][source][i])) return -1;
    end
    return -1;
  endfunction

  // Takes the matched entry and the lost ones before it. Tests note the reset
  // before the link is actually lost, so an entry accepted after it can still
  // cross in order before the loss. Such a delivery leaves the gap open until
  // the link is up again.
  function model_entry_t take(model_chan_e chan, int source, int index);
    model_entry_t entry;
    repeat (index) void'(q[chan][source].pop_front());
    entry = q[chan][source].pop_front();
    if (index > 0 || (entry.at >= reset_at && $realtime >= cut_end)) gap_allowed[chan][source] = 1'b0;
    return entry;
  endfunction

  // entries accepted before the last link reset, which can no longer cross
  function int drop_before_reset(model_chan_e chan, int source);
    int dropped = 0;
    for (int i = q[chan][source].size() - 1; i >= 0; i--) begin
      if (q[chan][source][i].at >= reset_at) continue;
      q[chan][source].delete(i);
      dropped++;
    end
    return dropped;
  endfunction

  function bit empty();
    for (int c = 0; c < MC_COUNT; c++)
    for (int d = 0; d < DIES; d++) for (int i = 0; i < q[c][d].size(); i++) if (!old(q[c][d][i])) return 1'b0;
    return 1'b1;
  endfunction

  function string pending();
    string text = "";
    for (int d = 0; d < DIES; d++) begin
      string route = d == 0 ? "A->B" : "B->A";
      text = {
        text,
        $sformatf(
            "%s aw %0d w %0d ar %0d b %0d r %0d s %0d; ",
            route,
            q[MC_AW][d].size(),
            q[MC_W][d].size(),
            q[MC_AR][d].size(),
            q[MC_B][d].size(),
            q[MC_R][d].size(),
            q[MC_S][d].size()
        )
      };
    end
    return text;
  endfunction
endclass
