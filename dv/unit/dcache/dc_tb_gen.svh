// dc_tb_gen: program generator. Random mode draws loads of every size at naturally aligned
// offsets and stores over a small pool of lines (a few sets, more tags per set than ways, two
// error lines per set), so that hits, misses, same-line merges, dirty evictions, refills of lines
// still in the write-back buffer and bank conflicts are frequent; stores often repeat the
// previous store's doubleword (drain bypass). Directed operations are queued by the test and
// come first.
class dc_tb_gen;
  dc_tb_rng rng;
  int unsigned num_sets;  // sets of the pool
  int unsigned num_tags;  // tags per set
  int unsigned sets[$];  // set indices of the pool
  bit random_on;
  int unsigned load_pct;  // share of loads among random operations
  int unsigned dev_pct;  // device accesses per thousand operations
  int unsigned err_pml;  // accesses to error lines per thousand
  int unsigned same_word_pct;  // stores to the previous store's doubleword
  int unsigned ro_pct;  // loads of the read-only lines (rewritten by the L2 model's snoops)
  int unsigned lrsc_pml;  // LR and SC per thousand operations
  u64 last_lr;
  u64 last_store;
  int unsigned next_seq;
  dc_tb_op queue[$];  // directed operations
  dc_tb_op pending;  // operation peeked and not yet taken (it has not entered the window)

  function new(dc_tb_rng rng, int unsigned num_ways);
    int unsigned s;
    this.rng = rng;
    num_sets = 4;
    num_tags = num_ways + num_ways / 2 + 2;
    while (sets.size() < num_sets) begin
      s = rng.below(64);
      if (!(s inside {sets})) sets.push_back(s);
    end
    random_on     = 1'b0;
    load_pct      = 55;
    dev_pct       = 8;
    err_pml       = 15;
    same_word_pct = 30;
    ro_pct        = 0;
    lrsc_pml      = 0;
    last_lr       = pool_line(0, sets[0]);
    last_store    = pool_line(0, sets[0]);
    next_seq      = 0;
  endfunction

  function u64 pool_line(int unsigned tag, int unsigned set);
    return PoolBase + 64'(tag) * 4096 + 64'(set) * 64;
  endfunction

  // Read-only lines: two tags past the pool's in each pool set; never stored to.
  function u64 ro_line(int unsigned k);
    return pool_line(num_tags + k % 2, sets[(k/2)%num_sets]);
  endfunction

  function u64 ro_pick();
    return ro_line(rng.below(2 * num_sets));
  endfunction

  function dc_tb_op make(op_kind_e kind, u64 addr, int size, u64 data);
    dc_tb_op op;
    op = new(next_seq, kind, addr, size, data);
    next_seq++;
    return op;
  endfunction

  function void push(op_kind_e kind, u64 addr, int size, u64 data);
    queue.push_back(make(kind, addr, size, data));
  endfunction

  function bit has_next();
    return pending != null || queue.size() != 0 || random_on;
  endfunction

  // Next operation (directed first); peek keeps it until take.

  function dc_tb_op peek();
    if (pending == null) begin
      if (queue.size() != 0) pending = queue.pop_front();
      else if (random_on) pending = random_op();
    end
    return pending;
  endfunction

  function void take();
    pending = null;
  endfunction

  // Naturally aligned offset of an access of 2^size bytes within a doubleword.
  function u64 offset(int unsigned size);
    u64 o;
    o = 64'(rng.below(8));
    return (o >> size) << size;
  endfunction

  function dc_tb_op random_op();
    int unsigned size;
    u64          line;
    u64          addr;
    u64          data;
    op_kind_e    kind;
    size = rng.below(4);
    data = rng.next();
    if (rng.below(1000) < dev_pct) begin
      kind = rng.chance(50) ? TbDevLoad : TbDevStore;
      case (rng.below(
          4
      ))
        0: line = DevSlvErr;
        1: line = DevDecErr;
        default: line = DevBase;
      endcase
      addr = line + 64'(rng.below(64) * 8) + offset(size);
      return make(kind, addr, int'(size), data);
    end
    if (lrsc_pml != 0 && rng.below(1000) < lrsc_pml) begin
      // LR on a pool line, or an SC, mostly to the address of the last LR
      if (rng.chance(50)) begin
        last_lr = pool_line(rng.below(num_tags), sets[rng.below(num_sets)]) + 64'(rng.below(8) * 8);
        return make(TbLr, last_lr, 3, data);
      end
      addr = rng.chance(75) ? last_lr :
          pool_line(rng.below(num_tags), sets[rng.below(num_sets)]) + 64'(rng.below(8) * 8);
      return make(TbSc, addr, 3, data);
    end
    kind = rng.chance(load_pct) ? TbLoad : TbStore;
    if (kind == TbLoad && ro_pct != 0 && rng.chance(ro_pct)) begin
      return make(TbLoad, ro_pick() + 64'(rng.below(8) * 8) + offset(size), int'(size), data);
    end
    if (kind == TbStore && rng.chance(same_word_pct)) begin
      addr = {last_store[63:3], 3'b000} + offset(size);
    end else begin
      if (rng.below(1000) < err_pml) begin
        line = ErrBase + 64'(rng.below(2)) * 4096 + 64'(sets[rng.below(num_sets)]) * 64;
      end else begin
        line = pool_line(rng.below(num_tags), sets[rng.below(num_sets)]);
      end
      addr = line + 64'(rng.below(8) * 8) + offset(size);
    end
    if (kind == TbStore) last_store = addr;
    return make(kind, addr, int'(size), data);
  endfunction
endclass
