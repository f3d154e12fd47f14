// fe_tb_axi_mem: AXI4 read slave over the program image. Fixed-seed random AR back-pressure,
// random latency per burst, random gaps between R beats and interleaving of the beats of
// different IDs; every beat of a line marked bad answers SLVERR or DECERR. Checks the I-cache's
// AR fields against doc/units/icache.rst ("Misses and refill") and the AXI4 handshake rules
// (AR held stable until accepted, R payload from the slave held until accepted).
// Cycle protocol: drive() before the DUT settles, sample() after.
class fe_tb_axi_mem;
  typedef struct {
    axi_id_t     id;
    addr_t       addr;  // start address (critical block)
    int unsigned beat;  // next beat
    longint      due;   // first cycle a beat may be sent
  } txn_t;

  fe_tb_image  img;
  fe_tb_rng    rng;
  int unsigned num_ids;
  int unsigned ar_ready_pct;
  int unsigned max_latency;
  txn_t        txn                                                             [$];
  bit          cur_valid;
  int          cur_idx;
  axi_r_t      cur_r;
  bit          ar_wait;  // AR was valid and not accepted last cycle
  axi_ax_t     ar_prev;
  // Statistics
  int unsigned ar_count;
  int unsigned err_beats;
  int unsigned max_outstanding;
  bit          interleaved;  // beats of two IDs were interleaved at least once
  int          last_beat_id;
  bit          last_beat_mid;

  function new(fe_tb_image img_i, logic [63:0] seed, int unsigned num_ids_i,
               int unsigned ar_ready_pct_i, int unsigned max_latency_i);
    img          = img_i;
    rng          = new(seed ^ 64'hA41);
    num_ids      = num_ids_i;
    ar_ready_pct = ar_ready_pct_i;
    max_latency  = max_latency_i;
    reset();
  endfunction

  function void reset();
    txn.delete();
    cur_valid     = 1'b0;
    ar_wait       = 1'b0;
    last_beat_mid = 1'b0;
  endfunction

  function int unsigned outstanding();
    return txn.size();
  endfunction

  function addr_t beat_addr(txn_t t);
    return (t.addr & ~addr_t'(63)) | ((t.addr + addr_t'(16 * t.beat)) & addr_t'(63));
  endfunction

  function void drive(longint cycle, ref elm_axi_rsp_t rsp);
    rsp          = '0;
    rsp.ar_ready = rng.chance(ar_ready_pct, 100);
    if (!cur_valid && txn.size() > 0 && !rng.chance(1, 5)) begin
      int cand[$];
      bit seen[int];
      // The oldest burst of each ID may send (same-ID bursts stay in order).
      foreach (txn[k]) begin
        if (!seen.exists(int'(txn[k].id))) begin
          seen[int'(txn[k].id)] = 1'b1;
          if (txn[k].due <= cycle) cand.push_back(k);
        end
      end
      if (cand.size() > 0) begin
        addr_t a;
        cur_idx    = cand[rng.below(cand.size())];
        a          = beat_addr(txn[cur_idx]);
        cur_valid  = 1'b1;
        cur_r.id   = txn[cur_idx].id;
        cur_r.data = img.read_beat(a);
        cur_r.resp = img.beat_resp(a);
        cur_r.last = (txn[cur_idx].beat == 3);
      end
    end
    rsp.r_valid = cur_valid;
    rsp.r       = cur_valid ? cur_r : '0;
  endfunction

  function void sample (longint cycle, elm_axi_req_t req, elm_axi_rsp_t rsp);
    if (req.aw_valid || req.w_valid) $fatal(1, "axi: write channel used by the I-cache");
    if (ar_wait && (!req.ar_valid || req.ar != ar_prev)) begin
      $fatal(1, "axi: AR dropped or changed before ar_ready (was %p)", ar_prev);
    end
    ar_wait = req.ar_valid && !rsp.ar_ready;
    ar_prev = req.ar;
    if (req.ar_valid && rsp.ar_ready) begin
      txn_t t;
      axi_ax_t ar = req.ar;
      if (ar.len != 3 || ar.size != 4 || ar.burst != AxiBurstWrap || ar.lock != 0) begin
        $fatal(1, "axi: AR burst fields len=%0d size=%0d burst=%0d lock=%0d", ar.len, ar.size,
               ar.burst, ar.lock);
      end
      if (ar.cache != AxiCacheWriteBack || ar.prot != 3'b101) begin
        $fatal(1, "axi: AR cache=%b prot=%b", ar.cache, ar.prot);
      end
      if (ar.addr[3:0] != 0 || !img.in_region(addr_t'(ar.addr))) begin
        $fatal(1, "axi: AR address %h not a block in the memory region", ar.addr);
      end
      if (ar.id >= num_ids) $fatal(1, "axi: AR id %0d beyond the miss entries", ar.id);
      foreach (txn[k]) begin
        if (txn[k].id == ar.id) $fatal(1, "axi: AR id %0d reused while outstanding", ar.id);
      end
      t.id   = ar.id;
      t.addr = addr_t'(ar.addr);
      t.beat = 0;
      t.due  = cycle + 2 + rng.below(rng.chance(1, 8) ? 4 * max_latency : max_latency);
      txn.push_back(t);
      ar_count++;
      if (txn.size() > max_outstanding) max_outstanding = txn.size();
    end
    if (cur_valid && req.r_ready) begin
      if (last_beat_mid && int'(cur_r.id) != last_beat_id) interleaved = 1'b1;
      last_beat_id  = int'(cur_r.id);
      last_beat_mid = !cur_r.last;
      if (cur_r.resp != AxiRespOkay) err_beats++;
      txn[cur_idx].beat++;
      if (txn[cur_idx].beat == 4) txn.delete(cur_idx);
      cur_valid = 1'b0;
    end
  endfunction
endclass
