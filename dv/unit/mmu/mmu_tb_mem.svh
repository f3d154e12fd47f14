// mmu_tb_mem: memory model of the page tables, one 64-bit word per doubleword address (unwritten
// words read as zero, an invalid PTE), with poisoned doublewords that answer err (as an
// uncorrectable line would) and the main-memory range of the memory map (PTE reads elsewhere
// are access faults before any read).
class mmu_tb_mem;
  pte_t words[u64];
  bit poison[u64];
  u64 mem_base;
  u64 mem_size;

  function new(u64 base, u64 size);
    mem_base = base;
    mem_size = size;
  endfunction

  function bit is_main(u64 pa);
    return pa >= mem_base && pa - mem_base < mem_size;
  endfunction

  function pte_t read(u64 pa);
    u64 k = pa >> 3;
    return words.exists(k) ? words[k] : '0;
  endfunction

  function void write(u64 pa, pte_t v);
    words[pa>>3] = v;
  endfunction

  function bit is_poisoned(u64 pa);
    return poison.exists(pa >> 3);
  endfunction

  function void set_poison(u64 pa);
    poison[pa>>3] = 1'b1;
  endfunction

  // Compare-and-set as one atomic step: returns the old value, ok when it was written.
  function pte_t cas(u64 pa, pte_t cmp, pte_t swap, output bit ok);
    pte_t old = read(pa);
    ok = (old == cmp);
    if (ok) write(pa, swap);
    return old;
  endfunction
endclass
