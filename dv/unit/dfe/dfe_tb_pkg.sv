// =============================================================================
// dfe_tb_pkg.sv : capture channel reference model for the unit testbench
// =============================================================================

package dfe_tb_pkg;

  // Transaction-level model of one capture channel. Calls arrive in edge order:
  // trigger and release effects first, then the lead-port sample of that edge.

  typedef struct {
    int          bank;
    int          word;
    logic [31:0] data;
  } exp_wr_t;

  class dfe_chan_model;

    typedef enum {
      M_OFF,
      M_ARMING,
      M_ARMED,
      M_FLOW
    } mode_e;

    localparam int RING = 1024;

    int                 chan;

    // Settings
    bit          [ 4:0] ports;
    int                 group;
    int                 banks      [5];
    int                 pre;
    int                 wmark;

    // Counts
    mode_e              mode;
    bit                 with_group;
    int unsigned        wr;
    int unsigned        base;
    int unsigned        trig;
    int                 fill;
    int                 intact;
    longint             drop;
    bit                 held;
    int                 age;
    int                 pre_held;
    bit                 kill;
    bit                 abort_wait;
    bit                 relerr;
    int                 triggers;
    bit          [ 4:0] lost_ports;
    int unsigned        held_index;
    bit                 from_wait;
    bit                 from_fresh;
    int unsigned        from_index;

    // Expected ring contents, by port and word
    logic        [31:0] ring       [5] [RING];
    bit                 ring_valid [5] [RING];

    function new(int chan);
      this.chan = chan;
      reset();
    endfunction

    function void reset();
      ports = '0;
      group = 0;
      foreach (banks[p]) banks[p] = 0;
      pre   = 0;
      wmark = 0;
      mode  = M_OFF;
      kill  = 0;
      clear_counts();
    endfunction

    function void clear_counts();
      with_group = 0;
      wr         = 0;
      base       = 0;
      trig       = 0;
      fill       = 0;
      intact     = 0;
      drop       = 0;
      held       = 0;
      age        = 0;
      pre_held   = 0;
      abort_wait = 0;
      relerr     = 0;
      triggers   = 0;
      lost_ports = '0;
      held_index = 0;
      from_wait  = 0;
      from_fresh = 0;
      from_index = 0;
      foreach (ring_valid[p, w]) ring_valid[p][w] = 0;
    endfunction

    function int lead();
      for (int p = 0; p < 5; p++) begin
        if (ports[p]) return p;
      end
      return -1;
    endfunction

    // Enable taken on the bus
    function void enable(bit on);
      if (on && mode == M_OFF) begin
        clear_counts();
        mode = M_ARMING;
      end else if (!on) begin
        mode      = M_OFF;
        from_wait = 0;
      end
    endfunction

    // Every ring bank now shows the channel as owner
    function void bound();
      if (mode == M_ARMING) mode = M_ARMED;
    endfunction

    // History kept is min(age + PRE, INTACT)
    function void apply(int a, int p);
      int k;
      k          = (a + p < intact) ? a + p : intact;
      trig       = (wr - a) & 16'hFFFF;
      base       = (wr - k) & 16'hFFFF;
      fill       = k;
      held       = 0;
      mode       = M_FLOW;
      with_group = 0;
      triggers++;
    endfunction

    function void trigger();
      if (mode == M_ARMED && !kill && !held) begin
        apply(0, pre);
      end else if ((mode == M_FLOW || mode == M_ARMED) && !held) begin
        held       = 1;
        age        = 0;
        pre_held   = pre;
        held_index = wr;
      end
    endfunction

    // Index a is before index b, modulo 2^16
    static function bit index_before(int unsigned a, int unsigned b);
      return ((a - b) & 16'hFFFF) >= 16'h8000;
    endfunction

    // Search point taken on the bus, before this edge's trigger and sample
    function void search_from(int unsigned index);
      if (mode == M_OFF) return;
      if (held && index_before(held_index, index)) held = 0;
      from_wait  = 1;
      from_fresh = 1;
      from_index = index & 16'hFFFF;
    endfunction

    // The lead-port sample of this edge is the restart sample
    function bit restart_due(logic [4:0] valid);
      int l;
      bit due;
      l = lead();
      due = from_wait && !from_fresh && (mode == M_ARMED || mode == M_FLOW) && l >= 0 && valid[l] &&
            !index_before(wr, from_index);
      if (due) from_wait = 0;
      from_fresh = 0;
      return due;
    endfunction

    // Release that takes effect before the next sample
    function void release_to(int unsigned index);
      int unsigned amount;
      if (mode != M_FLOW) begin
        relerr = 1;
        return;
      end
      amount = (index - base) & 16'hFFFF;
      if (amount <= fill) begin
        base = index & 16'hFFFF;
        fill -= amount;
      end else begin
        relerr = 1;
      end
    endfunction

    // Packet group now owns the ring
    function void handed();
      if (mode == M_FLOW) with_group = 1;
    endfunction

    // The ring is back with the channel, abort over
    function void ring_back();
      if (mode != M_FLOW || abort_wait) return;
      if (held) begin
        apply(age, pre_held);
      end else begin
        mode = M_ARMED;
        fill = intact;
      end
    endfunction

    function void kill_change(bit on);
      if (on && !kill && mode == M_FLOW) abort_wait = 1;
      kill = on;
      if (!kill && held && mode == M_ARMED) apply(age, pre_held);
    endfunction

    function void rearm();
      if (abort_wait) begin
        abort_wait = 0;
        with_group = 1;
      end
    endfunction

    // Lead-port sample; returns 1 if it was dropped. The write of a port in
    // taken is lost to the other channel, and the index steps all the same.
    function bit sample (logic [4:0] valid, logic [31:0] data[5], logic [4:0] taken,
                         ref exp_wr_t q[5][$]);
      int l;
      bit write;
      l = lead();
      if (l < 0 || !valid[l]) return 0;
      if (mode == M_ARMED) begin
        write = 1;
        if (fill < RING) fill++;
      end else if (mode == M_FLOW) begin
        write = (fill < RING);
        if (write) fill++;
      end else begin
        return 0;
      end
      if (!write) begin
        if (drop < 64'hFFFF_FFFF) drop++;
        return 1;
      end
      for (int p = 0; p < 5; p++) begin
        if (ports[p] && taken[p]) begin
          lost_ports[p] = 1'b1;
        end else if (ports[p]) begin
          exp_wr_t e;
          e.bank = banks[p];
          e.word = wr % RING;
          e.data = data[p];
          q[p].push_back(e);
          ring[p][wr%RING]       = data[p];
          ring_valid[p][wr%RING] = 1;
        end
      end
      wr = (wr + 1) & 16'hFFFF;
      if (intact < RING) intact++;
      if (held && age < RING) age++;
      return 0;
    endfunction

  endclass

  // Detector, noise floor and AGC of one channel, one call per detector sample
  class dfe_det_model;

    // Results after one sample, by the edge it was presented at
    typedef struct {
      int unsigned presented;
      longint      nf;
      int          state;
      int          count;
      int          settle;
      int          fires;
    } after_t;

    // Settings
    bit           enable;
    int           port;
    int           delay;
    int           window;
    int           nf_shift;
    int           th_hi;
    int           th_lo;
    int           gate;
    int           dwell;
    bit           agc_enable;
    bit     [3:0] agc_map;
    int           agc_step;
    int           agc_settle;
    longint       agc_hi;
    longint       agc_lo;

    // State
    int           hist_i     [$];
    int           hist_q     [$];
    longint       term_r     [$];
    longint       term_i     [$];
    longint       term_p     [$];
    longint       nf;
    int           state;
    int           count;
    int           settle;
    int           fires;
    int           samples;
    bit           mute;
    bit           restart_wait;
    after_t       recent     [$];

    function new();
      enable     = 0;
      port       = 0;
      delay      = 0;
      window     = 0;
      nf_shift   = 0;
      th_hi      = 0;
      th_lo      = 0;
      gate       = 0;
      dwell      = 0;
      agc_enable = 0;
      agc_map    = 0;
      agc_step   = 0;
      agc_settle = 0;
      agc_hi     = 0;
      agc_lo     = 0;
      clear();
    endfunction

    function void clear();
      hist_i.delete();
      hist_q.delete();
      term_r.delete();
      term_i.delete();
      term_p.delete();
      nf      = 0;
      state   = 0;
      count   = 0;
      settle  = 0;
      fires   = 0;
      samples = 0;
      mute    = 0;
      restart_wait = 0;
      recent.delete();
    endfunction

    function void keep(int unsigned presented);
      after_t a;
      a.presented = presented;
      a.nf        = nf;
      a.state     = state;
      a.count     = count;
      a.settle    = settle;
      a.fires     = fires;
      recent.push_back(a);
      if (recent.size() > 32) void'(recent.pop_front());
    endfunction

    // Results after the last sample presented at edge e - lag or earlier
    function after_t at(int unsigned e, int lag);
      after_t a;
      a = '{0, 0, 0, 0, 0, 0};
      foreach (recent[k]) begin
        if (recent[k].presented + lag <= e) a = recent[k];
      end
      return a;
    endfunction

    static function bit same_decision(after_t a, after_t b);
      return a.state == b.state && a.count == b.count && a.fires == b.fires;
    endfunction

    // Whether a cut one edge earlier or later would have read differently
    bit nf_moves_early;
    bit nf_moves_late;
    bit decision_moves_early;
    bit decision_moves_late;

    // Disable taken at edge e. NF keeps the samples presented up to edge
    // e - nf_lag and the decision those up to e - decision_lag, and the rest
    // of the pipeline is lost.
    function void cut(int unsigned e, int nf_lag, int decision_lag);
      after_t nf_at;
      after_t decision_at;
      nf_at                = at(e, nf_lag);
      decision_at          = at(e, decision_lag);
      nf_moves_early       = (at(e, nf_lag + 1).nf != nf_at.nf);
      nf_moves_late        = (at(e, nf_lag - 1).nf != nf_at.nf);
      decision_moves_early = !same_decision(at(e, decision_lag + 1), decision_at);
      decision_moves_late  = !same_decision(at(e, decision_lag - 1), decision_at);
      nf                   = nf_at.nf;
      state                = decision_at.state;
      count                = decision_at.count;
      settle               = decision_at.settle;
      fires                = decision_at.fires;
      recent.delete();
    endfunction

    static function longint labs(longint v);
      return (v < 0) ? -v : v;
    endfunction

    // Returns 1 when the detector fires; steps gain[] when the AGC changes it
    function bit step(int si, int sq, bit armed, bit capture, ref int gain[4]);
      int     d;
      int     w;
      int     di;
      int     dq;
      longint cr;
      longint ci;
      longint p;
      longint sum_r;
      longint sum_i;
      longint sum_p;
      longint ar;
      longint ai;
      longint m;
      bit     hi;
      bit     lo;
      bit     gt;
      bit     fire;
      int     need;
      int     next_gain[4];
      bit     changed;

      d  = (delay == 0) ? 32 : delay;
      w  = (window == 0) ? 32 : window;
      di = (hist_i.size() >= d) ? hist_i[d-1] : 0;
      dq = (hist_q.size() >= d) ? hist_q[d-1] : 0;
      hist_i.push_front(si);
      hist_q.push_front(sq);
      if (hist_i.size() > 32) begin
        void'(hist_i.pop_back());
        void'(hist_q.pop_back());
      end
      samples++;

      cr = longint'(si) * di + longint'(sq) * dq;
      ci = longint'(sq) * di - longint'(si) * dq;
      p  = longint'(di) * di + longint'(dq) * dq;
      term_r.push_front(cr);
      term_i.push_front(ci);
      term_p.push_front(p);
      if (term_r.size() > 32) begin
        void'(term_r.pop_back());
        void'(term_i.pop_back());
        void'(term_p.pop_back());
      end
      sum_r = 0;
      sum_i = 0;
      sum_p = 0;
      for (int k = 0; k < w && k < term_r.size(); k++) begin
        sum_r += term_r[k];
        sum_i += term_i[k];
        sum_p += term_p[k];
      end

      ar = labs(sum_r);
      ai = labs(sum_i);
      m = (ar >= ai) ? ar + ai / 2 : ai + ar / 2;
      hi = (sum_p > 0) && (256 * m >= th_hi * sum_p);
      lo = (sum_p > 0) && (256 * m >= th_lo * sum_p);
      gt = (16 * sum_p > gate * nf);
      if (!capture) nf = nf - (nf >> nf_shift) + (sum_p >> nf_shift);

      // The restart sample of a search point starts the decision afresh and
      // ends the mute
      if (restart_wait) begin
        restart_wait = 0;
        mute         = 0;
        state        = 0;
        count        = 0;
      end

      fire = 0;
      if (settle > 0) begin
        settle--;
        state = 0;
        count = 0;
        return 0;
      end

      if (enable) begin
        need = (dwell == 0) ? 1 : dwell;
        case (state)
          0:
          if (hi && gt) begin
            count = 1;
            state = 1;
          end
          1:
          if (lo && gt) begin
            count++;
          end else begin
            count = 0;
            state = 0;
          end
          default: if (!lo) state = 0;
        endcase
        if (state == 1 && count >= need) begin
          fire  = 1;
          state = 2;
          count = 0;
          if (fires < 65535) fires++;
        end
      end

      if (agc_enable && armed) begin
        changed = 0;
        for (int k = 0; k < 4; k++) begin
          next_gain[k] = gain[k];
          if (agc_map[k]) begin
            if (sum_p > agc_hi) next_gain[k] = (gain[k] > agc_step) ? gain[k] - agc_step : 0;
            else if (sum_p < agc_lo)
              next_gain[k] = (gain[k] + agc_step > 63) ? 63 : gain[k] + agc_step;
          end
          if (next_gain[k] != gain[k]) changed = 1;
        end
        if (changed) begin
          gain   = next_gain;
          settle = agc_settle;
        end
      end
      return fire && !mute;
    endfunction

  endclass

endpackage
