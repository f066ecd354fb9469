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

typedef struct {
  logic [MODEL_W-1:0] payload;
  realtime at;
  bit stale;
} model_entry_t;

// each channel of each direction is one queue: the link delivers every
// transfer once, in the order it was accepted, at the partner's port.
// A link reset cuts every queue: what was accepted before it may arrive
// as a prefix, and the ports add their completions.
class rd2d_link_model;
  model_entry_t q[MC_COUNT][DIES][$];
  realtime reset_at = -1.0;
  realtime cut_end = -1.0;
  bit cut[MC_COUNT][DIES];

  function int partner(int die);
    return 1 - die;
  endfunction

  function void push(model_chan_e chan, int source, logic [MODEL_W-1:0] payload, bit stale = 1'b0);
    q[chan][source].push_back('{payload, $realtime, stale});
  endfunction

  // Each die cuts its queues at its own link reset, which the partner of the
  // die that was reset reaches some time later. Everything accepted before
  // both dies are active again is therefore old: it may arrive as a prefix.
  function void link_reset();
    reset_at = $realtime;
    cut_end  = 1.0e30;
    for (int c = 0; c < MC_COUNT; c++) for (int d = 0; d < DIES; d++) cut[c][d] = 1'b1;
  endfunction

  function void link_up();
    if (reset_at >= 0.0) cut_end = $realtime;
  endfunction

  function bit before_cut(realtime at);
    return reset_at >= 0.0 && at < cut_end;
  endfunction

  function bit old(model_entry_t entry);
    return entry.stale || entry.at < cut_end;
  endfunction

  // index of the entry a delivery matches, or -1; entries before it were lost at a reset
  function int match(model_chan_e chan, int source, logic [MODEL_W-1:0] payload);
    if (q[chan][source].size() == 0) return -1;
    if (q[chan][source][0].payload === payload) return 0;
    if (!cut[chan][source]) return -1;
    for (int i = 0; i < q[chan][source].size(); i++) if (q[chan][source][i].payload === payload) return i;
    return -1;
  endfunction

  function int lost_entries();
    int total = 0;
    for (int c = 0; c < MC_COUNT; c++)
    for (int d = 0; d < DIES; d++) for (int i = 0; i < q[c][d].size(); i++) if (old(q[c][d][i])) total++;
    return total;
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
