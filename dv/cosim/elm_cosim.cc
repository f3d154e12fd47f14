// elm_cosim: lock-step co-simulation of the core's retire trace against Spike, over DPI-C.
//
// Spike's processor_t runs on a memory model of its own (RAM at ram_base for ram_size bytes,
// the HTIF page as a device window, everything else an access fault: the memory map that the
// offline reference uses). The testbench calls elm_cosim_step() for every trace slot, in
// order: Spike executes one instruction (or takes one trap) and its PC, instruction bits,
// privilege, register write, store, load address and trap are compared with the slot. After
// each cycle with retirements the testbench passes the core's CSR state and
// elm_cosim_check_state() compares it with Spike's. Values that legitimately differ are
// forced from the core into Spike: counter and mip reads, implementation-defined ID CSRs,
// device loads and host-word loads, the custom M-mode CSR window, SC failures; misa stays the
// core's (a write to it in Spike is undone). Interrupts: elm_cosim_tick() records the
// interrupt lines of every cycle as the interrupt agent drives them. The core samples them
// into its CSR file one edge later (irq_lines_q; doc/integration.rst: no synchronizer on the
// ports) and takes an interrupt a fixed number of cycles after that sample (kIrqDelayMin to
// kIrqDelayMax trace cycles after the lines were driven, 3). When the trace shows an
// interrupt, Spike's mip gets the lines of the cycle in that window in which the core's choice
// was Spike's choice (none: the test fails, naming the lines around it), Spike decides
// whether and which interrupt to take, and the core must agree; the lines are out of Spike's
// mip during every other step (the core's latency from line to trap is not Spike's).
// elm_cosim_tick() also reports an interrupt that stays pending and enabled without being
// taken. Every function that can find a divergence returns nonzero and leaves its description
// in elm_cosim_message().
// The wheel's libriscv.so is built with the pre-C++11 std::string ABI, and processor_t holds
// strings before its state: this file must use the same layout (it shares no string with the
// rest of the simulation, which keeps the default ABI).
#define _GLIBCXX_USE_CXX11_ABI 0
#include <riscv/processor.h>
#include <riscv/mmu.h>
#include <riscv/simif.h>
#include <riscv/encoding.h>

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <iostream>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <unordered_map>
#include <vector>

// The testbench's ELF reader (dv/agents/elm_tb_elf.c): segments as loaded, symbols. Spike's
// own loader is not used: the wheel's libfesvr.a is built for another C++ string ABI.
extern "C" {
int elm_elf_load(const char* path);
int elm_elf_num_segments(void);
long long elm_elf_seg_addr(int i);
long long elm_elf_seg_size(int i);
int elm_elf_seg_byte(int i, long long off);
long long elm_elf_symbol(const char* name);
}

namespace {

constexpr uint64_t kPageBytes = 4096;
constexpr int kLogTypeX = 0;    // log_reg_write key type: integer register
constexpr int kLogTypeF = 1;    // floating-point register
constexpr int kLogTypeCsr = 4;  // CSR
constexpr uint32_t kOpSystem = 0x73;
constexpr uint32_t kOpAmo = 0x2f;
constexpr uint32_t kFunct5Lr = 0x02;
constexpr uint32_t kFunct5Sc = 0x03;
constexpr uint64_t kSwIpMask = (1u << 1) | (1u << 5) | (1u << 9);  // SSIP, STIP, SEIP
constexpr uint64_t kLineMask = 0xaaa;  // the six interrupt lines in mip positions
// Trace cycles (1: the cycle before the trace slot's) from the cycle in which the interrupt
// agent drives the lines (the value passed to elm_cosim_tick() in that cycle) to the trace
// slot of the interrupt the core took on them: one edge into the CSR file's line flops, one
// into the commit stage's interrupt register (its cause is recomputed every cycle), the head
// event, and the trace one cycle after retirement. Measured: in irq_random (Management, 1495
// interrupts) Spike's choice on the lines of 3 cycles before agreed with the core's cause for
// every interrupt, on those of 2 and 4 cycles before for 1487 and 1030
// (elm_cosim_irq_report() prints these counts in every run with interrupts).
constexpr uint64_t kIrqDelayMin = 3;
constexpr uint64_t kIrqDelayMax = 3;
constexpr size_t kIrqHistory = 16;  // cycles of line history kept (power of two)
constexpr int kCsrSpace = 4096;      // CSR addresses (12 bits)
constexpr int kPrivCsr = 0xfff;      // elm_cosim_core_csr's address of the privilege level

// RAM and device window as Spike's simif_t sees them. RAM is kept in 4 KiB pages allocated on
// first use; the device window answers loads with zero (the core's value is forced afterwards)
// and records that a device access happened in the current step.
class cosim_bus_t : public simif_t {
 public:
  uint64_t ram_base = 0;
  uint64_t ram_size = 0;
  uint64_t dev_base = 0;
  uint64_t dev_size = 0;
  bool device_load = false;
  cfg_t cfg;
  std::map<size_t, processor_t*> harts;
  std::unordered_map<uint64_t, std::unique_ptr<uint8_t[]>> pages;

  bool in_ram(uint64_t pa) const { return pa >= ram_base && pa - ram_base < ram_size; }
  bool in_dev(uint64_t pa) const { return pa >= dev_base && pa - dev_base < dev_size; }

  uint8_t* page(uint64_t pa) {
    auto& p = pages[pa / kPageBytes];
    if (!p) {
      p.reset(new uint8_t[kPageBytes]);
      memset(p.get(), 0, kPageBytes);
    }
    return p.get();
  }

  char* addr_to_mem(reg_t pa) override {
    if (!in_ram(pa)) return nullptr;
    return reinterpret_cast<char*>(page(pa) + pa % kPageBytes);
  }
  bool mmio_load(reg_t pa, size_t len, uint8_t* bytes) override {
    if (!in_dev(pa) || !in_dev(pa + len - 1)) return false;
    memset(bytes, 0, len);
    device_load = true;
    return true;
  }
  bool mmio_store(reg_t pa, size_t len, const uint8_t*) override {
    return in_dev(pa) && in_dev(pa + len - 1);
  }
  void proc_reset(unsigned) override {}
  const cfg_t& get_cfg() const override { return cfg; }
  const std::map<size_t, processor_t*>& get_harts() const override { return harts; }
  const char* get_symbol(uint64_t) override { return nullptr; }

  // Byte access for loading and the final image; bytes outside RAM are dropped (read zero).
  void read_chunk(uint64_t a, size_t len, void* dst) {
    for (size_t i = 0; i < len; i++) {
      static_cast<uint8_t*>(dst)[i] = in_ram(a + i) ? page(a + i)[(a + i) % kPageBytes] : 0;
    }
  }
  void write_chunk(uint64_t a, size_t len, const void* src) {
    for (size_t i = 0; i < len; i++) {
      if (in_ram(a + i)) page(a + i)[(a + i) % kPageBytes] = static_cast<const uint8_t*>(src)[i];
    }
  }
  uint64_t read64(uint64_t pa) {
    uint64_t v = 0;
    read_chunk(pa, 8, &v);
    return v;
  }
};

// Spike prints one commit-log line per retired instruction; counting the bytes written tells
// whether a step retired an instruction or took a trap.
ssize_t count_write(void* cookie, const char*, size_t n) {
  *static_cast<uint64_t*>(cookie) += n;
  return static_cast<ssize_t>(n);
}

struct cosim_t {
  cosim_bus_t bus;
  processor_t* proc = nullptr;
  FILE* log = nullptr;
  uint64_t log_bytes = 0;
  std::ostringstream sout;
  std::string message;
  std::vector<uint64_t> host_words;  // tohost and fromhost: loads forced from the core
  // CSR values of the core (elm_cosim_core_csr) by address, and the addresses given so far in
  // ascending order (the order in which they are synchronized and compared).
  std::vector<uint64_t> core_csr = std::vector<uint64_t>(kCsrSpace);
  std::vector<bool> core_csr_given = std::vector<bool>(kCsrSpace);
  std::vector<int> core_csr_addrs;
  bool failed = false;
  // Statistics and forced values.
  uint64_t steps = 0;
  uint64_t traps = 0;
  uint64_t interrupts = 0;
  uint64_t forced_csr = 0;
  uint64_t forced_load = 0;
  uint64_t forced_sc = 0;
  uint64_t emulated = 0;
  uint64_t forced_cause = 0;
  uint64_t csr_checks = 0;
  // Last LR (for an SC that succeeds on the core).
  bool lr_valid = false;
  uint64_t lr_addr = 0;
  // Interrupt pending and enabled in Spike's state, not taken by the core.
  uint64_t irq_open_cycles = 0;
  uint64_t irq_limit = 1000;
  std::vector<uint64_t> page_list;
  // Interrupt lines of the last kIrqHistory ticks (index: tick number modulo kIrqHistory).
  uint64_t line_hist[kIrqHistory] = {};
  uint64_t ticks = 0;
  uint64_t irq_delay_seen[kIrqHistory] = {};  // interrupts taken, per matching delay
};

cosim_t* g = nullptr;

void fail(const char* fmt, ...) {
  char buf[1024];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof(buf), fmt, ap);
  va_end(ap);
  if (!g->failed) g->message = buf;
  g->failed = true;
}

state_t* st() { return g->proc->get_state(); }

uint64_t spike_csr(int addr) {
  try {
    return g->proc->get_csr(addr);
  } catch (...) {
    return ~0ull;
  }
}

bool is_csr_op(uint32_t insn) {
  return (insn & 0x7f) == kOpSystem && ((insn >> 12) & 3) != 0;
}

// CSR reads whose value the core and Spike legitimately differ in: counters other than
// instret, the interrupt-pending registers (lines), and the implementation's ID registers.
bool forced_csr(uint32_t csr) {
  if (csr == CSR_CYCLE || csr == CSR_TIME || csr == CSR_MCYCLE) return true;
  if (csr >= CSR_HPMCOUNTER3 && csr <= CSR_HPMCOUNTER31) return true;
  if (csr >= CSR_MHPMCOUNTER3 && csr <= CSR_MHPMCOUNTER31) return true;
  if (csr == CSR_MIP || csr == CSR_SIP) return true;
  if (csr == CSR_MVENDORID || csr == CSR_MARCHID || csr == CSR_MIMPID || csr == 0xf15) {
    return true;
  }
  return false;
}

// The custom M-mode CSR window of the safety unit: Spike has no model of it.
bool custom_csr(uint32_t csr) { return csr >= 0x7c0 && csr <= 0x7ff; }

const char* priv_name(uint64_t p) { return p == 0 ? "U" : p == 1 ? "S" : p == 3 ? "M" : "?"; }

std::string slot_str(uint64_t pc, uint32_t insn, int trap, int intr, int cause, uint64_t tval,
                     int rd_valid, int rd_fp, int rd, uint64_t rd_wdata, int mem_valid,
                     int mem_we, uint64_t mem_addr, uint64_t mem_wdata, int mem_size) {
  char b[320];
  if (trap) {
    snprintf(b, sizeof(b), "pc %016" PRIx64 " TRAP %s cause %d tval %016" PRIx64, pc,
             intr ? "interrupt" : "exception", cause, tval);
    return b;
  }
  int n = snprintf(b, sizeof(b), "pc %016" PRIx64 " insn %08x", pc, insn);
  if (rd_valid) {
    n += snprintf(b + n, sizeof(b) - n, " %c%d=%016" PRIx64, rd_fp ? 'f' : 'x', rd, rd_wdata);
  }
  if (mem_valid && mem_we) {
    n += snprintf(b + n, sizeof(b) - n, " store[%016" PRIx64 "]=%016" PRIx64 "/%d", mem_addr,
                  mem_wdata, 1 << mem_size);
  } else if (mem_valid) {
    n += snprintf(b + n, sizeof(b) - n, " load[%016" PRIx64 "]", mem_addr);
  }
  return b;
}

std::string spike_str() {
  char b[600];
  int n = snprintf(b, sizeof(b), "Spike: pc %016" PRIx64 " priv %s", st()->pc,
                   priv_name(st()->prv));
  for (auto& w : st()->log_reg_write) {
    int type = w.first & 0xf;
    uint64_t reg = w.first >> 4;
    if (type == kLogTypeX && reg != 0) {
      n += snprintf(b + n, sizeof(b) - n, " x%" PRIu64 "=%016" PRIx64, reg, w.second.v[0]);
    } else if (type == kLogTypeF) {
      n += snprintf(b + n, sizeof(b) - n, " f%" PRIu64 "=%016" PRIx64, reg, w.second.v[0]);
    } else if (type == kLogTypeCsr && n < 500) {
      n += snprintf(b + n, sizeof(b) - n, " csr%03" PRIx64 "=%016" PRIx64, reg, w.second.v[0]);
    }
  }
  for (auto& m : st()->log_mem_write) {
    if (n < 560) {
      n += snprintf(b + n, sizeof(b) - n, " store[%016" PRIx64 "]=%016" PRIx64 "/%d",
                    std::get<0>(m), std::get<1>(m), std::get<2>(m));
    }
  }
  for (auto& m : st()->log_mem_read) {
    if (n < 580) n += snprintf(b + n, sizeof(b) - n, " load[%016" PRIx64 "]", std::get<0>(m));
  }
  return b;
}

void clear_logs() {
  st()->log_reg_write.clear();
  st()->log_mem_read.clear();
  st()->log_mem_write.clear();
  g->bus.device_load = false;
}

// One Spike step; returns true when it retired an instruction (a commit-log line was
// written), false when it took a trap instead.
bool spike_step() {
  uint64_t before = g->log_bytes;
  g->proc->step(1);
  fflush(g->log);
  return g->log_bytes != before;
}

// The trap Spike took: cause, tval and epc of the mode it entered.
void spike_trap(uint64_t& cause, uint64_t& tval, uint64_t& epc) {
  bool s = st()->prv == PRV_S;
  cause = spike_csr(s ? CSR_SCAUSE : CSR_MCAUSE);
  tval = spike_csr(s ? CSR_STVAL : CSR_MTVAL);
  epc = spike_csr(s ? CSR_SEPC : CSR_MEPC);
}

// The interrupt Spike takes with the lines v in mip (and its software-written bits), in its
// current privilege and enables: the privileged specification's order, M-level (not
// delegated) before S-level, and within a level MEI, MSI, MTI, SEI, SSI, STI. -1: none.
int spike_irq_choice(uint64_t v) {
  uint64_t pend = ((v & kLineMask) | (spike_csr(CSR_MIP) & kSwIpMask)) & spike_csr(CSR_MIE);
  uint64_t deleg = spike_csr(CSR_MIDELEG);
  uint64_t mstatus = spike_csr(CSR_MSTATUS);
  uint64_t prv = st()->prv;
  bool m_en = prv < PRV_M || (mstatus & MSTATUS_MIE);
  bool s_en = prv < PRV_S || (prv == PRV_S && (mstatus & MSTATUS_SIE));
  uint64_t m = m_en ? (pend & ~deleg) : 0;
  uint64_t s = s_en ? (pend & deleg) : 0;
  uint64_t e = m != 0 ? m : s;
  for (int c : {IRQ_M_EXT, IRQ_M_SOFT, IRQ_M_TIMER, IRQ_S_EXT, IRQ_S_SOFT, IRQ_S_TIMER}) {
    if ((e >> c) & 1) return c;
  }
  return -1;
}

// The lines passed to the tick of delay cycles before the current trace cycle (1: the last
// tick; 1 <= delay <= kIrqHistory), zero before the first tick.
uint64_t line_at(uint64_t delay) {
  return g->ticks + 1 >= delay ? g->line_hist[(g->ticks + 1 - delay) % kIrqHistory] : 0;
}

}  // namespace

extern "C" {

// Create Spike, load the ELF, start at boot_pc in M mode. Returns 0 on success.
int elm_cosim_init(const char* elf, const char* isa, long long boot_pc, long long ram_base,
                   long long ram_size, long long dev_base, long long dev_size) {
  delete g;
  g = new cosim_t();
  g->bus.ram_base = ram_base;
  g->bus.ram_size = ram_size;
  g->bus.dev_base = dev_base;
  g->bus.dev_size = dev_size;
  g->bus.cfg.isa = strdup(isa);
  g->bus.cfg.priv = "MSU";
  g->bus.cfg.hartids = {0};
  g->bus.cfg.pmpregions = 16;
  g->bus.cfg.pmpgranularity = 4;
  g->bus.cfg.mem_layout = {mem_cfg_t(ram_base, ram_size)};
  g->bus.cfg.start_pc = boot_pc;
  cookie_io_functions_t io = {nullptr, count_write, nullptr, nullptr};
  g->log = fopencookie(&g->log_bytes, "w", io);
  try {
    g->proc = new processor_t(g->bus.cfg.isa, "MSU", &g->bus.cfg, &g->bus, 0, false, g->log,
                              g->sout);
  } catch (std::exception& e) {
    fail("Spike refuses ISA %s: %s", isa, e.what());
    return 1;
  } catch (...) {
    fail("Spike refuses ISA %s", isa);
    return 1;
  }
  g->bus.harts[0] = g->proc;
  // Sv39 as the core's MMU (Spike takes it from the device tree otherwise; without it satp is
  // bare-only and page faults cannot be delegated).
  g->proc->set_max_vaddr_bits(39);
  g->proc->enable_log_commits();
  g->proc->reset();
  if (elm_elf_load(elf) != 0) {
    fail("cannot load %s into Spike", elf);
    return 1;
  }
  for (int i = 0; i < elm_elf_num_segments(); i++) {
    uint64_t a = elm_elf_seg_addr(i);
    for (long long o = 0; o < elm_elf_seg_size(i); o++) {
      uint8_t b = static_cast<uint8_t>(elm_elf_seg_byte(i, o));
      g->bus.write_chunk(a + o, 1, &b);
    }
  }
  for (const char* name : {"tohost", "fromhost"}) {
    long long s = elm_elf_symbol(name);
    if (s >= 0) g->host_words.push_back(static_cast<uint64_t>(s));
  }
  st()->pc = boot_pc;
  return 0;
}

// A CSR whose reset value is implementation-defined (PMP): the core's reset value is written
// into Spike before the first step.
void elm_cosim_sync_csr(int addr, long long value) { g->proc->put_csr(addr, value); }

void elm_cosim_set_irq_limit(long long cycles) { g->irq_limit = cycles; }

const char* elm_cosim_message() { return g ? g->message.c_str() : "co-simulation not started"; }

// The HTIF host wrote memory on the program's behalf (syscall return values): Spike's memory
// gets the same bytes.
void elm_cosim_host_write(long long pa, long long data, int bytes) {
  if (g == nullptr || g->proc == nullptr) return;
  g->bus.write_chunk(pa, bytes, &data);
}

// One trace slot. Returns 0 when Spike agrees, 1 on the first divergence.
int elm_cosim_step(long long pc_i, int insn_i, int priv, int trap, int intr, int cause,
                   long long tval_i, int rd_valid, int rd_fp, int rd, long long rd_wdata_i,
                   int mem_valid, int mem_we, long long mem_addr_i, long long mem_wdata_i,
                   int mem_size) {
  if (g == nullptr || g->proc == nullptr) return 1;
  if (g->failed) return 1;
  const uint64_t pc = pc_i;
  const uint32_t insn = insn_i;
  const uint64_t tval = tval_i;
  const uint64_t rd_wdata = rd_wdata_i;
  const uint64_t mem_addr = mem_addr_i;
  const uint64_t mem_wdata = mem_wdata_i;
  // The slot as text, formatted only for a failure message (most slots need none).
  const auto core = [&]() {
    return slot_str(pc, insn, trap, intr, cause, tval, rd_valid, rd_fp, rd, rd_wdata, mem_valid,
                    mem_we, mem_addr, mem_wdata, mem_size);
  };
  g->steps++;
  if (st()->pc != pc) {
    fail("PC: core %s; Spike is at pc %016" PRIx64, core().c_str(), st()->pc);
    return 1;
  }
  if (!trap && st()->prv != static_cast<reg_t>(priv)) {
    fail("privilege: core %s in %s mode; Spike in %s mode", core().c_str(), priv_name(priv),
         priv_name(st()->prv));
    return 1;
  }
  clear_logs();

  // ---- Traps ----
  if (trap) {
    uint64_t t_insn = 0;  // the trapping instruction as Spike fetches it (if it can)
    try {
      t_insn = g->proc->get_mmu()->load_insn(pc).insn.bits();
    } catch (...) {
      t_insn = 0;
    }
    uint64_t mip_before = spike_csr(CSR_MIP);
    uint64_t lines = 0;
    if (intr) {
      if (cause >= 16) {
        fail("interrupt %d on the trace: Spike has no model of it; core %s", cause,
             core().c_str());
        return 1;
      }
      // The lines of the cycle the core decided in: the cycle of the window whose lines make
      // Spike choose the core's cause; none such: the latest cycle, and Spike's choice stands.
      uint64_t delay = 0;
      for (uint64_t d = kIrqDelayMin; d <= kIrqDelayMax && delay == 0; d++) {
        if (spike_irq_choice(line_at(d)) == cause) delay = d;
      }
      for (uint64_t d = 1; d < kIrqHistory; d++) {
        if (spike_irq_choice(line_at(d)) == cause) g->irq_delay_seen[d]++;
      }
      lines = line_at(delay != 0 ? delay : kIrqDelayMin);
      if (delay == 0) {
        char hist[160];
        int n = 0;
        for (uint64_t d = kIrqDelayMax + 2; d >= 1 && n < 140; d--) {
          n += snprintf(hist + n, sizeof(hist) - n, " %03" PRIx64, line_at(d));
        }
        fail("interrupt: core took cause %d at pc %016" PRIx64 ", but the lines %" PRIu64
             "-%" PRIu64 " cycles before (%03" PRIx64 ") make Spike choose %d (mie %03" PRIx64
             ", mideleg %03" PRIx64 ", mstatus %016" PRIx64 ", priv %s; lines from %" PRIu64
             " cycles back:%s)",
             cause, pc, kIrqDelayMin, kIrqDelayMax, lines, spike_irq_choice(lines),
             spike_csr(CSR_MIE), spike_csr(CSR_MIDELEG), spike_csr(CSR_MSTATUS),
             priv_name(st()->prv), kIrqDelayMax + 2, hist);
        return 1;
      }
      st()->mip->backdoor_write_with_mask(kLineMask, lines | (mip_before & kSwIpMask));
    }
    bool retired = spike_step();
    if (intr) st()->mip->backdoor_write_with_mask(kLineMask, mip_before);
    if (retired) {
      fail("core took a trap, Spike retired the instruction: core %s; %s", core().c_str(),
           spike_str().c_str());
      return 1;
    }
    uint64_t s_cause, s_tval, s_epc;
    spike_trap(s_cause, s_tval, s_epc);
    uint64_t c_cause = (static_cast<uint64_t>(intr != 0) << 63) | static_cast<uint64_t>(cause);
    // A misaligned LR, SC or AMO may raise address-misaligned (the core) or access-fault
    // (Spike with Zicclsm): the ISA allows both. The core's cause is written into Spike when
    // both causes are delegated alike.
    if (!intr && s_cause != c_cause && s_epc == pc && (t_insn & 0x7f) == kOpAmo &&
        ((c_cause == 4 && s_cause == 5) || (c_cause == 6 && s_cause == 7))) {
      uint64_t deleg = spike_csr(CSR_MEDELEG);
      if (((deleg >> c_cause) & 1) == ((deleg >> s_cause) & 1)) {
        g->proc->put_csr(st()->prv == PRV_S ? CSR_SCAUSE : CSR_MCAUSE, c_cause);
        s_cause = c_cause;
        g->forced_cause++;
      }
    }
    if (s_cause != c_cause || s_epc != pc) {
      fail("trap cause: core %s; Spike took cause %s%" PRIu64 " at epc %016" PRIx64,
           core().c_str(), (s_cause >> 63) ? "interrupt " : "exception ", s_cause & 0xff, s_epc);
      return 1;
    }
    if (s_tval != tval) {
      fail("trap value: core %s; Spike tval %016" PRIx64, core().c_str(), s_tval);
      return 1;
    }
    g->traps++;
    if (intr) {
      g->interrupts++;
      g->irq_open_cycles = 0;
    }
    g->lr_valid = false;
    return 0;
  }

  // ---- Instructions ----
  uint64_t s_insn = 0;
  try {
    s_insn = g->proc->get_mmu()->load_insn(pc).insn.bits();
  } catch (...) {
    s_insn = ~0ull;
  }
  bool compressed = (insn & 3) != 3;
  if ((compressed ? (s_insn & 0xffff) : (s_insn & 0xffffffff)) !=
      (compressed ? (insn & 0xffff) : insn)) {
    fail("instruction bits: core %s; Spike fetches %08" PRIx64, core().c_str(), s_insn);
    return 1;
  }
  const bool csr_op = !compressed && is_csr_op(insn);
  const uint32_t csr = insn >> 20;
  const bool amo = !compressed && (insn & 0x7f) == kOpAmo;
  const uint32_t funct5 = insn >> 27;
  const bool is_sc = amo && funct5 == kFunct5Sc;

  // Custom CSRs: executed by the core only; Spike gets the result and the next PC.
  if (csr_op && custom_csr(csr)) {
    if (rd_valid && !rd_fp) st()->XPR.write(rd, rd_wdata);
    st()->pc = pc + 4;
    g->proc->put_csr(CSR_MINSTRET, spike_csr(CSR_MINSTRET) + 1);
    g->emulated++;
    return 0;
  }
  // SC: a failure on the core is legitimate (the reservation may be lost at any time).
  const bool core_sc_ok = is_sc && rd_valid && rd_wdata == 0;
  if (is_sc && !core_sc_ok) g->proc->get_mmu()->yield_load_reservation();

  const uint64_t misa_before = spike_csr(CSR_MISA);
  bool retired = spike_step();
  if (!retired) {
    uint64_t s_cause, s_tval, s_epc;
    spike_trap(s_cause, s_tval, s_epc);
    fail("core retired the instruction, Spike trapped (cause %s%" PRIu64 ", tval %016" PRIx64
         "): core %s",
         (s_cause >> 63) ? "interrupt " : "exception ", s_cause & 0xff, s_tval, core().c_str());
    return 1;
  }

  // Register write of Spike (x0 is never a write).
  bool s_rd_valid = false;
  bool s_rd_fp = false;
  uint64_t s_rd = 0;
  uint64_t s_val = 0;
  for (auto& w : st()->log_reg_write) {
    int type = w.first & 0xf;
    uint64_t reg = w.first >> 4;
    if ((type == kLogTypeX && reg != 0) || type == kLogTypeF) {
      s_rd_valid = true;
      s_rd_fp = type == kLogTypeF;
      s_rd = reg;
      s_val = w.second.v[0];
    }
  }
  const bool c_rd_valid = rd_valid && (rd_fp || rd != 0);
  // SC that succeeded on the core where Spike's reservation is gone: legitimate when the LR
  // reserved the same 64-byte granule (the reservation set may be larger than Spike's).
  if (core_sc_ok && s_rd_valid && s_val != 0) {
    uint64_t a = mem_addr;
    if (!(g->lr_valid && (g->lr_addr >> 6) == (a >> 6))) {
      fail("SC: core succeeded without a reservation Spike knows: core %s; %s", core().c_str(),
           spike_str().c_str());
      return 1;
    }
    unsigned bytes = ((insn >> 12) & 7) == 3 ? 8 : 4;
    try {
      if (bytes == 8) {
        g->proc->get_mmu()->store<uint64_t>(a, mem_wdata);
      } else {
        g->proc->get_mmu()->store<uint32_t>(a, static_cast<uint32_t>(mem_wdata));
      }
    } catch (...) {
      fail("SC: Spike cannot perform the store the core made: core %s", core().c_str());
      return 1;
    }
    st()->XPR.write(rd, 0);
    s_val = 0;
    g->forced_sc++;
  }
  if (amo && funct5 == kFunct5Lr) {
    g->lr_valid = true;
    g->lr_addr = mem_addr;
  } else if (is_sc) {
    g->lr_valid = false;
  }

  if (s_rd_valid != c_rd_valid || (c_rd_valid && (s_rd_fp != (rd_fp != 0) ||
                                                  s_rd != static_cast<uint64_t>(rd)))) {
    fail("destination register: core %s; %s", core().c_str(), spike_str().c_str());
    return 1;
  }
  // Loads whose value Spike cannot know: device space, the host words, forced CSR reads.
  bool host_load = false;
  for (auto& m : st()->log_mem_read) {
    for (uint64_t h : g->host_words) {
      uint64_t a = std::get<0>(m);
      if (a < h + 8 && a + std::get<2>(m) > h) host_load = true;
    }
  }
  bool force = (csr_op && forced_csr(csr)) || g->bus.device_load || host_load;
  if (c_rd_valid && force) {
    if (rd_fp) {
      freg_t f;
      f.v[0] = rd_wdata;
      f.v[1] = ~0ull;
      st()->FPR.write(rd, f);
    } else {
      st()->XPR.write(rd, rd_wdata);
    }
    if (csr_op) {
      g->forced_csr++;
    } else {
      g->forced_load++;
    }
  } else if (c_rd_valid && s_val != rd_wdata) {
    fail("destination value: core %s; %s", core().c_str(), spike_str().c_str());
    return 1;
  }

  // Store (one per instruction; AMOs store their result, a failed SC stores nothing).
  const auto& wr = st()->log_mem_write;
  bool c_store = mem_valid && mem_we;
  if (wr.size() > 1 || (wr.size() == 1) != c_store) {
    fail("store made or not: core %s; %s", core().c_str(), spike_str().c_str());
    return 1;
  }
  if (c_store) {
    unsigned bytes = 1u << mem_size;
    uint64_t mask = bytes >= 8 ? ~0ull : ((1ull << (8 * bytes)) - 1);
    if (std::get<0>(wr[0]) != mem_addr || std::get<2>(wr[0]) != bytes ||
        (std::get<1>(wr[0]) & mask) != (mem_wdata & mask)) {
      fail("store address, size or data: core %s; %s", core().c_str(), spike_str().c_str());
      return 1;
    }
  }
  // Load address.
  if (mem_valid && !mem_we && !st()->log_mem_read.empty() &&
      std::get<0>(st()->log_mem_read[0]) != mem_addr) {
    fail("load address: core %s; %s", core().c_str(), spike_str().c_str());
    return 1;
  }
  if (mem_valid && !mem_we && st()->log_mem_read.empty() && !csr_op && !is_sc) {
    fail("load made or not: core %s; %s", core().c_str(), spike_str().c_str());
    return 1;
  }
  // misa is implementation-defined: the core's is read-only (C always on, so mepc and sepc
  // keep bit 1 and no fetch is misaligned), Spike lets software clear C. A write to it is
  // undone in Spike.
  if (spike_csr(CSR_MISA) != misa_before) {
    g->proc->put_csr(CSR_MISA, misa_before);
    g->forced_csr++;
  }
  // medeleg: the core implements bits 0-15 (doc/registers.rst); Spike also lets software
  // delegate causes 18 (software check) and 19 (hardware error), which the core always takes
  // in M. A write to medeleg keeps Spike's bits 16 and up zero.
  const uint64_t medeleg = spike_csr(CSR_MEDELEG);
  if (medeleg >> 16) {
    g->proc->put_csr(CSR_MEDELEG, medeleg & 0xffff);
    g->forced_csr++;
  }
  return 0;
}

// The core's value of one CSR (called for every CSR of the list before elm_cosim_check_state).
void elm_cosim_core_csr(int addr, long long value) {
  if (addr < 0 || addr >= kCsrSpace) {
    fail("CSR address %d given for the state comparison is not a CSR address", addr);
    return;
  }
  if (!g->core_csr_given[addr]) {
    g->core_csr_given[addr] = true;
    auto& a = g->core_csr_addrs;
    a.insert(std::upper_bound(a.begin(), a.end(), addr), addr);
  }
  g->core_csr[addr] = value;
}

// Reset state: the privileged specification fixes only the privilege, mstatus.MIE and MPRV,
// misa and the PMP A and L fields at reset; every other CSR of the list starts with the core's
// value (written into Spike before the first step). mstatus is compared from the start. Spike's
// write keeps only the bits the specification lets the register hold (mepc and sepc bit 0 is
// zero with C), so a core value outside them fails the first elm_cosim_check_state.
void elm_cosim_sync_core_csrs() {
  for (int a : g->core_csr_addrs) {
    // fflags and frm are compared only: a write would make mstatus.FS Dirty.
    if (a == CSR_MSTATUS || a == CSR_MIP || a == kPrivCsr) continue;
    if (a == CSR_FFLAGS || a == CSR_FRM) continue;
    g->proc->put_csr(a, g->core_csr[a]);
  }
}

// Compare the core's CSR state (elm_cosim_core_csr) with Spike's after a cycle with
// retirements. mip is compared in its software-written bits only (the lines are the core's).
int elm_cosim_check_state(long long cycle) {
  if (g == nullptr || g->proc == nullptr || g->failed) return 1;
  g->csr_checks++;
  for (int a : g->core_csr_addrs) {
    // The privilege level is not a CSR (Spike's CSR file would throw for it).
    uint64_t s = a == kPrivCsr ? st()->prv : spike_csr(a);
    uint64_t v = g->core_csr[a];
    if (a == CSR_MIP) s &= kSwIpMask;
    if (a == CSR_MIE) s &= 0xfff;  // standard interrupts only
    if (s != v) {
      if (a == kPrivCsr) {
        fail("privilege after cycle %lld: core %s, Spike %s (Spike pc %016" PRIx64 ")", cycle,
             priv_name(v), priv_name(s), st()->pc);
      } else {
        fail("CSR %03x after cycle %lld: core %016" PRIx64 ", Spike %016" PRIx64
             " (Spike pc %016" PRIx64 ")",
             a, cycle, v, s, st()->pc);
      }
      return 1;
    }
  }
  return 0;
}

// Once per cycle: the interrupt lines in mip positions and whether the core may not take
// interrupts now (safe-state halt). An interrupt pending and enabled in Spike's state for more
// than the limit of cycles, not taken by the core, is a divergence.
int elm_cosim_tick(int lines, int hold, long long cycle) {
  if (g == nullptr || g->proc == nullptr || g->failed) return g == nullptr ? 1 : g->failed;
  g->ticks++;
  g->line_hist[g->ticks % kIrqHistory] = static_cast<uint64_t>(lines) & kLineMask;
  uint64_t pend = (static_cast<uint64_t>(lines) | (spike_csr(CSR_MIP) & kSwIpMask)) &
                  spike_csr(CSR_MIE);
  uint64_t deleg = spike_csr(CSR_MIDELEG);
  uint64_t mstatus = spike_csr(CSR_MSTATUS);
  uint64_t prv = st()->prv;
  bool m_en = prv < PRV_M || (mstatus & MSTATUS_MIE);
  bool s_en = prv < PRV_S || (prv == PRV_S && (mstatus & MSTATUS_SIE));
  uint64_t en = (m_en ? (pend & ~deleg) : 0) | ((s_en && prv <= PRV_S) ? (pend & deleg) : 0);
  if (en == 0 || hold) {
    g->irq_open_cycles = 0;
    return 0;
  }
  if (++g->irq_open_cycles > g->irq_limit) {
    fail("interrupt not taken: mip %03" PRIx64 " pending and enabled (mie %03" PRIx64
         ", mideleg %03" PRIx64 ", mstatus %016" PRIx64 ", priv %s) for %" PRIu64
         " cycles up to cycle %lld, Spike at pc %016" PRIx64,
         pend, spike_csr(CSR_MIE), deleg, mstatus, priv_name(prv), g->irq_open_cycles, cycle,
         st()->pc);
    return 1;
  }
  return 0;
}

// Spike's memory, for the final image comparison: the doubleword at pa.
long long elm_cosim_mem64(long long pa) { return g->bus.read64(pa); }

// Number of RAM pages Spike has touched (a snapshot), and the base address of page i of it.
int elm_cosim_num_pages() {
  g->page_list.clear();
  for (auto& p : g->bus.pages) g->page_list.push_back(p.first * kPageBytes);
  return static_cast<int>(g->page_list.size());
}

long long elm_cosim_page_base(int i) { return static_cast<long long>(g->page_list.at(i)); }

// The interrupts the core took, and for each delay 1 to kIrqHistory - 1 the number of them
// whose cause is Spike's choice on the lines of that many cycles before their trace slot.
const char* elm_cosim_irq_report() {
  static std::string r;
  if (g == nullptr) return "";
  std::ostringstream o;
  o << g->interrupts << " interrupts taken, lines " << kIrqDelayMin << "-" << kIrqDelayMax
    << " cycles before the slot; Spike's choice per delay:";
  for (size_t d = 1; d < kIrqHistory; d++) o << " " << d << ":" << g->irq_delay_seen[d];
  r = o.str();
  return r.c_str();
}

// Instructions compared, and the values forced from the core.
long long elm_cosim_stat(int which) {
  if (g == nullptr) return 0;
  switch (which) {
    case 0: return g->steps;
    case 1: return g->traps;
    case 2: return g->interrupts;
    case 3: return g->forced_csr;
    case 4: return g->forced_load;
    case 5: return g->forced_sc;
    case 6: return g->emulated;
    case 7: return g->csr_checks;
    case 8: return g->forced_cause;
    default:
      // 16 + d: interrupts whose lines were those of d cycles before their trace slot.
      if (which >= 16 && which < 16 + static_cast<int>(kIrqHistory)) {
        return g->irq_delay_seen[which - 16];
      }
      return 0;
  }
}

}  // extern "C"
