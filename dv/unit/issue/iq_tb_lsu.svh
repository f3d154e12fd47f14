// iq_tb_lsu: model of the address pipes as the issue unit sees them (doc/architecture.rst,
// "Speculative load wakeup and replay"). A memory micro-op arriving on mem_issue_o[a] is in AG
// that cycle t: a load wakes its destination on ld_wakeup_i[a] at t and, two cycles later
// (DC2), either returns its value on ld_res_i[a] or, for a random fraction, raises ld_cancel_i[a]
// with the same register and is replayed later: the pipe's agu_ready_i is lowered two cycles
// before the replay slot, so that no micro-op arrives from the queue then, and the replay wakes
// again in that slot (and may miss again). agu_ready_i is also lowered at random. Stores and
// fences complete in AG. A micro-op killed by a mispredict or a flush wakes and writes nothing
// afterwards. Error found here: a micro-op arriving on a pipe whose agu_ready_i was low.
class iq_tb_lsu;

  iq_tb_ref           rf;
  elm_tb_rng          rng;
  int                 n;
  int                 miss_pct;
  int                 busy_pct;
  // Outputs of this cycle
  wakeup_t            ld_wakeup                                                            [2];
  wakeup_t            ld_cancel                                                            [2];
  load_result_t       ld_res                                                               [2];
  bit           [1:0] agu_ready;
  string              error;
  // State: micro-op in DC2 by cycle and pipe, replay slots, loads waiting to replay
  int                 dc2[int];  // key cycle * 2 + pipe
  bit                 dc2_miss[int];
  int                 slot[int];  // key cycle * 2 + pipe: replay scheduled in that AG slot
  int                 replay_q                                                             [$];
  int                 replay_at                                                            [$];
  bit           [1:0] ready_hist[int];
  int                 n_cancels;
  int                 n_replays;

  function new(iq_tb_ref r, elm_tb_rng g);
    rf = r;
    rng = g;
    n = r.cfg.num_agus;
    miss_pct = 20;
    busy_pct = 5;
    clear();
  endfunction

  function void clear();
    dc2.delete();
    dc2_miss.delete();
    slot.delete();
    replay_q.delete();
    replay_at.delete();
  endfunction

  function void ag(int a, iq_tb_rec r, bit replay);
    int key = (rf.cycle + 2) * 2 + a;
    if (r.has_dst) begin
      bit miss = rng.chance(replay ? miss_pct / 3 : miss_pct);
      ld_wakeup[a].valid = 1'b1;
      ld_wakeup[a].fp = r.dst_fp;
      ld_wakeup[a].pdst = r.uop.pdst;
      dc2[key] = r.id;
      dc2_miss[key] = miss;
      if (!miss) begin
        r.final_wake = rf.cycle;
        r.ag_cyc = rf.cycle;
      end
    end else if (r.uop.fu == FuLoad || r.uop.fu == FuAmo) begin
      dc2[key] = r.id;
      dc2_miss[key] = 0;
    end else begin
      r.completed = 1;
    end
  endfunction

  function void step(issue_t mem_issue[2]);
    error = "";
    for (int a = 0; a < 2; a++) begin
      ld_wakeup[a] = '0;
      ld_wakeup[a].pdst = preg_t'(rng.next());
      ld_cancel[a] = '0;
      ld_cancel[a].pdst = preg_t'(rng.next());
      ld_res[a] = '0;
      ld_res[a].pdst = preg_t'(rng.next());
      ld_res[a].data = rng.next();
    end
    for (int a = 0; a < n; a++) begin
      int key = rf.cycle * 2 + a;
      // DC2: result or cancel of the micro-op in AG two cycles ago.
      if (dc2.exists(key)) begin
        iq_tb_rec r = rf.recs[dc2[key]];
        if (!r.killed) begin
          if (dc2_miss[key]) begin
            ld_cancel[a].valid = 1'b1;
            ld_cancel[a].fp = r.dst_fp;
            ld_cancel[a].pdst = r.uop.pdst;
            replay_q.push_back(r.id);
            replay_at.push_back(rf.cycle + rng.range(1, 12));
            n_cancels++;
          end else begin
            if (r.has_dst) begin
              ld_res[a].valid = 1'b1;
              ld_res[a].fp = r.dst_fp;
              ld_res[a].pdst = r.uop.pdst;
              ld_res[a].data = r.value;
              r.written = 1;
            end
            r.completed = 1;
          end
        end
        dc2.delete(key);
        dc2_miss.delete(key);
      end
      // AG: a micro-op from the queue, or a replay in a reserved slot.
      if (mem_issue[a].valid) begin
        int id = int'((mem_issue[a].uop.pc - 64'h0000_0040_0000_0000) >> 2);
        if (ready_hist.exists(rf.cycle - 2) && !ready_hist[rf.cycle-2][a])
          error = $sformatf(
              "micro-op on mem_issue_o[%0d] although agu_ready_i was low two cycles before", a
          );
        if (slot.exists(key)) error = $sformatf("micro-op on mem_issue_o[%0d] in a replay slot", a);
        if (rf.recs.exists(id) && !rf.recs[id].killed) ag(a, rf.recs[id], 0);
      end
      if (slot.exists(key)) begin
        iq_tb_rec r = rf.recs[slot[key]];
        slot.delete(key);
        if (!r.killed) begin
          ag(a, r, 1);
          n_replays++;
        end
      end
    end
    // Replays: reserve an AG slot two cycles ahead by lowering agu_ready now.
    agu_ready = '0;
    for (int a = 0; a < n; a++) agu_ready[a] = !rng.chance(busy_pct);
    for (int i = 0; i < replay_q.size(); i++) begin
      if (rf.recs[replay_q[i]].killed) begin
        replay_q.delete(i);
        replay_at.delete(i);
        i--;
        continue;
      end
      if (replay_at[i] <= rf.cycle) begin
        int a = rng.range(0, n - 1);
        int key = (rf.cycle + 2) * 2 + a;
        if (!slot.exists(key) && agu_ready[a]) begin
          agu_ready[a] = 1'b0;
          slot[key] = replay_q[i];
          replay_q.delete(i);
          replay_at.delete(i);
          i--;
        end
      end
    end
    ready_hist[rf.cycle] = agu_ready;
  endfunction

endclass
