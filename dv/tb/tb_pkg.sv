// Testbench package

package tb_pkg;
  import alb_params_pkg::*;
  import alb_fields_pkg::*;

`include "alb_model_dpi.svh"

  // Run state shared by the testbench modules
  longint unsigned cycle_now;
  int errors;
  int error_limit = 20;
  bit fatal_seen;

  // Memory layout of the images
  localparam longint unsigned CTX_TABLE_BASE = 64'h0000_0000_0008_0000;
  localparam longint unsigned TABLE_BASE = 64'h0000_0000_0100_0000;
  localparam longint unsigned GUEST_TABLE_BASE = 64'h0000_0000_0200_0000;
  localparam longint unsigned GUEST_OFFSET = 64'h0000_0040_0000_0000;
  localparam longint unsigned HASH_BASE = 64'h0000_0000_4000_0000;

  // PTE flag groups
  localparam bit [7:0] PTE_V = 8'h01;
  localparam bit [7:0] PTE_R = 8'h02;
  localparam bit [7:0] PTE_W = 8'h04;
  localparam bit [7:0] PTE_X = 8'h08;
  localparam bit [7:0] PTE_U = 8'h10;
  localparam bit [7:0] PTE_G = 8'h20;
  localparam bit [7:0] PTE_A = 8'h40;
  localparam bit [7:0] PTE_D = 8'h80;
  localparam bit [7:0] PTE_RWX = 8'h0E;
  localparam bit [7:0] PTE_AD = 8'hC0;

  typedef struct {
    bit v;
    bit [2:0] s1mode;
    bit [1:0] s2mode;
    bit s1adue;
    bit s2adue;
    bit [15:0] asid;
    bit [13:0] vmid;
    longint unsigned s1root;
    longint unsigned s2root;
    bit umode;
    bit rsvd;
    longint unsigned hbase;
    int unsigned hlog2;
    int unsigned hbound;
    int unsigned hnprobe;
    bit [14:0] horder;
    bit stall;
  } ctx_t;

  typedef struct {
    bit [15:0] ctxid;
    bit [63:0] va;
    bit [1:0] acc;
    bit check_fault;
    bit [3:0] exp_fault;
    bit check_ppn;
    bit [43:0] exp_ppn;
    bit no_model;
    bit err_check;
    bit err_ctx;
    bit err_waiter;
    int unsigned err_pos;
    longint unsigned err_line;
    bit amo_check;
    longint unsigned amo_addr;
  } req_t;

  // Response of a request of the page-request tests: window start, and whether the model's walk
  // gives a recoverable fault of a STALL context at every instant that matches it
  typedef struct {
    int unsigned client;
    int unsigned tag;
    bit [15:0] ctxid;
    bit [63:0] va;
    bit [1:0] acc;
    int unsigned fault;
    longint unsigned t_accept;
    longint unsigned t_from;
    longint unsigned t_rsp;
    bit must_stall;
    bit stored;
  } prq_rsp_t;

  // Read errors as the memory sent them: per 64-byte line, the first burst beat that carried the
  // error in the latest read of the line, and the number of such reads
  int unsigned mem_err_beat[longint unsigned];
  int unsigned mem_err_reads[longint unsigned];

  // Cycle of the latest AtomicCompare that changed memory, per 8-byte word
  longint unsigned amo_done_cycle[longint unsigned];

  // Largest context table that the block can read
  localparam longint unsigned CTX_TABLE_END = CTX_TABLE_BASE + 64 * 65536;

  // Report an error
  function automatic void tb_fail(string msg);
    $display("[%0d] ERROR: %s", cycle_now, msg);
    errors++;
  endfunction

  // Report an error of a repeating kind: the first three in full, the rest counted
  int unsigned kind_count[string];

  function automatic void tb_fail_kind(string kind, string msg);
    if (!kind_count.exists(kind)) kind_count[kind] = 0;
    kind_count[kind]++;
    if (kind_count[kind] <= 3) tb_fail(msg);
  endfunction

  function automatic void report_kinds();
    foreach (kind_count[k])
      if (kind_count[k] > 3) $display("ERROR: %0d more of kind %s not shown", kind_count[k] - 3, k);
  endfunction

  // Step a xorshift state. The state is passed by value and returned, because Verilator loses a
  // module variable passed to an inout argument of a package function.
  function automatic longint unsigned xs_step(longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic longint unsigned xs_seed(longint unsigned seed, longint unsigned salt);
    longint unsigned state;
    state = (seed + 1) * 64'h9E37_79B9_7F4A_7C15 ^ (salt * 64'hBF58_476D_1CE4_E5B9);
    if (state == 0) state = 64'h1234_5678_9ABC_DEF1;
    state = xs_step(xs_step(state));
    return state;
  endfunction

  // Builder random stream
  longint unsigned build_rng = 64'h2545_F491_4F6C_DD1D;

  function automatic longint unsigned brand64();
    build_rng = xs_step(build_rng);
    return build_rng;
  endfunction

  function automatic int unsigned brand(int unsigned n);
    if (n == 0) return 0;
    build_rng = xs_step(build_rng);
    return int'(build_rng % n);
  endfunction

  // Table allocation
  longint unsigned next_table = TABLE_BASE;
  longint unsigned next_guest = GUEST_TABLE_BASE;
  longint unsigned next_hash = HASH_BASE;
  int unsigned table_pages;

  // Second stage used while building first-stage tables of a nested context
  bit build_nested;
  longint unsigned build_s2root;
  int build_s2top;

  function automatic void builder_reset(longint unsigned seed);
    build_rng = xs_seed(seed, 77);
    next_table = TABLE_BASE;
    next_guest = GUEST_TABLE_BASE;
    next_hash = HASH_BASE;
    table_pages = 0;
    build_nested = 0;
  endfunction

  function automatic int top_level(int unsigned mode);
    case (mode)
      1: return 2;
      2: return 3;
      3: return 4;
      default: return -1;
    endcase
  endfunction

  function automatic int unsigned shift_of(int unsigned size);
    case (size)
      ALB_SIZE_4K: return 12;
      ALB_SIZE_64K: return 16;
      ALB_SIZE_2M: return 21;
      ALB_SIZE_1G: return 30;
      default: return 39;
    endcase
  endfunction

  function automatic int unsigned level_of_size(int unsigned size);
    case (size)
      ALB_SIZE_4K, ALB_SIZE_64K: return 0;
      ALB_SIZE_2M: return 1;
      ALB_SIZE_1G: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic void mem_write(longint unsigned addr, longint unsigned data);
    alb_mem_write64(addr, data, cycle_now);
  endfunction

  function automatic longint unsigned mem_read(longint unsigned addr);
    return alb_mem_read64(addr);
  endfunction

  function automatic longint unsigned make_pte(longint unsigned ppn, bit [7:0] flags);
    return ((ppn & 64'hFFF_FFFF_FFFF) << 10) | 64'(flags);
  endfunction

  // Allocate physical table pages, zeroed
  function automatic longint unsigned alloc_pages(int unsigned pages, int unsigned align_pages);
    longint unsigned pa;
    longint unsigned align;
    align = 64'(align_pages) * 4096;
    pa = (next_table + align - 1) / align * align;
    next_table = pa + 64'(pages) * 4096;
    table_pages += pages;
    for (int unsigned i = 0; i < pages * 512; i++) mem_write(pa + 8 * i, 0);
    return pa;
  endfunction

  function automatic int unsigned table_index(longint unsigned va, int level, int top, bit x4);
    longint unsigned shifted;
    shifted = va >> (12 + 9 * level);
    if (x4 && level == top) return int'(shifted & 64'h7FF);
    return int'(shifted & 64'h1FF);
  endfunction

  // Second-stage mapping of one guest page, created on demand
  function automatic void s2_map(longint unsigned gpa, int unsigned level, longint unsigned pa_ppn,
                                 bit [7:0] flags);
    longint unsigned slot;
    slot = pte_slot(build_s2root, build_s2top, 1, 0, gpa, level);
    mem_write(slot, make_pte(pa_ppn, flags));
  endfunction

  // Guest table page: a guest-physical page backed at GUEST_OFFSET
  function automatic longint unsigned alloc_guest_table();
    longint unsigned gpa;
    gpa = next_guest;
    next_guest += 4096;
    for (int unsigned i = 0; i < 512; i++) mem_write(gpa + GUEST_OFFSET + 8 * i, 0);
    s2_map(gpa, 0, (gpa + GUEST_OFFSET) >> 12, PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD);
    table_pages++;
    return gpa;
  endfunction

  function automatic longint unsigned space_pa(longint unsigned addr, bit guest);
    return guest ? addr + GUEST_OFFSET : addr;
  endfunction

  // Address of the PTE at one level, with every table above it created
  function automatic longint unsigned pte_slot(longint unsigned root_ppn, int top, bit x4, bit guest,
                                               longint unsigned va, int level);
    longint unsigned tbl;
    longint unsigned slot;
    longint unsigned pte;
    longint unsigned fresh;
    tbl = root_ppn << 12;
    for (int l = top; l > level; l--) begin
      slot = tbl + 8 * table_index(va, l, top, x4);
      pte = mem_read(space_pa(slot, guest));
      if (pte[0] && pte[3:1] == 0) begin
        tbl = ((pte >> 10) & 64'hFFF_FFFF_FFFF) << 12;
      end else begin
        if (pte[0]) tb_fail($sformatf("builder: leaf at level %0d in the way of va %h", l, va));
        fresh = guest ? alloc_guest_table() : alloc_pages(1, 1);
        mem_write(space_pa(slot, guest), make_pte(fresh >> 12, PTE_V));
        tbl = fresh;
      end
    end
    return space_pa(tbl + 8 * table_index(va, level, top, x4), guest);
  endfunction

  // Root table for a stage
  function automatic longint unsigned alloc_root(bit x4, bit guest);
    if (guest) return alloc_guest_table() >> 12;
    return alloc_pages(x4 ? 4 : 1, x4 ? 4 : 1) >> 12;
  endfunction

  // Context entry
  function automatic void write_ctx(int unsigned id, ctx_t c);
    bit [127:0] beat0;
    bit [127:0] beat1;
    longint unsigned addr;
    beat0 = '0;
    beat1 = '0;
    beat0[ALB_CTX_V] = c.v;
    beat0[ALB_CTX_S1MODE_HI:ALB_CTX_S1MODE_LO] = c.s1mode;
    beat0[ALB_CTX_S2MODE_HI:ALB_CTX_S2MODE_LO] = c.s2mode;
    beat0[ALB_CTX_S1ADUE] = c.s1adue;
    beat0[ALB_CTX_S2ADUE] = c.s2adue;
    beat0[ALB_CTX_ASID_HI:ALB_CTX_ASID_LO] = c.asid;
    beat0[ALB_CTX_VMID_HI:ALB_CTX_VMID_LO] = c.vmid;
    beat0[ALB_CTX_S1ROOT_HI:ALB_CTX_S1ROOT_LO] = c.s1root[43:0];
    beat0[ALB_CTX_S2ROOT_HI:ALB_CTX_S2ROOT_LO] = c.s2root[43:0];
    beat0[ALB_CTX_UMODE] = c.umode;
    beat0[ALB_CTX_RSVD0] = c.rsvd;
    beat1[ALB_CTX_HBASE_HI:ALB_CTX_HBASE_LO] = c.hbase[43:0];
    beat1[ALB_CTX_HLOG2_HI:ALB_CTX_HLOG2_LO] = c.hlog2[4:0];
    beat1[ALB_CTX_HBOUND_HI:ALB_CTX_HBOUND_LO] = c.hbound[3:0];
    beat1[ALB_CTX_HNPROBE_HI:ALB_CTX_HNPROBE_LO] = c.hnprobe[2:0];
    beat1[ALB_CTX_HORDER_HI:ALB_CTX_HORDER_LO] = c.horder;
    beat1[ALB_CTX_STALL] = c.stall;
    addr = CTX_TABLE_BASE + 64 * 64'(id);
    mem_write(addr, beat0[63:0]);
    mem_write(addr + 8, beat0[127:64]);
    mem_write(addr + 16, beat1[63:0]);
    mem_write(addr + 24, beat1[127:64]);
    for (int k = 4; k < 8; k++) mem_write(addr + 8 * k, 0);
  endfunction

  function automatic ctx_t ctx_default();
    ctx_t c;
    c = '{default: 0};
    c.v = 1;
    return c;
  endfunction

  // Context with fresh root tables
  function automatic ctx_t new_radix_ctx(int unsigned id, int unsigned s1mode, int unsigned s2mode,
                                         bit adue, bit umode);
    ctx_t c;
    c = ctx_default();
    c.s1mode = 3'(s1mode);
    c.s2mode = 2'(s2mode);
    c.s1adue = adue;
    c.s2adue = adue;
    c.umode = umode;
    c.asid = 16'(id + 1);
    c.vmid = 14'(s2mode != 0 ? id + 1 : 0);
    if (s2mode != 0) c.s2root = alloc_root(1, 0);
    use_ctx(c);
    if (s1mode >= 1 && s1mode <= 3) c.s1root = alloc_root(0, s2mode != 0);
    write_ctx(id, c);
    return c;
  endfunction

  // Select the second stage that later first-stage builds go through
  function automatic void use_ctx(ctx_t c);
    build_nested = c.s2mode != 0;
    build_s2root = c.s2root;
    build_s2top = top_level(c.s2mode);
  endfunction

  // Address of a first-stage PTE slot of a context
  function automatic longint unsigned s1_slot(ctx_t c, longint unsigned va, int level);
    use_ctx(c);
    return pte_slot(c.s1root, top_level(c.s1mode), 0, build_nested, va, level);
  endfunction

  // Map one first-stage leaf of the given size (the page is guest-physical under a second stage)
  function automatic void map_page(ctx_t c, longint unsigned va, int unsigned size, longint unsigned ppn,
                                   bit [7:0] flags);
    longint unsigned base;
    longint unsigned slot;
    int unsigned level;
    level = level_of_size(size);
    if (size == ALB_SIZE_64K) begin
      base = va & ~64'hFFFF;
      for (int k = 0; k < 16; k++) begin
        slot = s1_slot(c, base | (64'(k) << 12), 0);
        mem_write(slot, make_pte((ppn & ~64'hF) | 64'h8, flags) | (64'h1 << 63));
      end
    end else begin
      slot = s1_slot(c, va, int'(level));
      mem_write(slot, make_pte(ppn, flags));
    end
    if (build_nested) s2_map(ppn << 12, size == ALB_SIZE_64K ? 0 : level,
                             ((ppn << 12) + GUEST_OFFSET) >> 12, PTE_V | PTE_RWX | PTE_U | PTE_AD);
  endfunction

  // Random PPN aligned to a size
  function automatic longint unsigned rand_ppn(int unsigned size);
    longint unsigned ppn;
    ppn = brand64() & 64'h0FF_FFFF_FFFF;
    case (size)
      ALB_SIZE_64K: ppn = (ppn & ~64'hF) | 64'h8;
      ALB_SIZE_2M: ppn &= ~64'h1FF;
      ALB_SIZE_1G: ppn &= ~64'h3_FFFF;
      ALB_SIZE_512G: ppn &= ~64'h7FF_FFFF;
      default: ;
    endcase
    return ppn;
  endfunction

  // Expected PPN of a 4 KiB page inside a leaf
  function automatic longint unsigned page_ppn(longint unsigned leaf_ppn, int unsigned size,
                                               longint unsigned va);
    longint unsigned low;
    int unsigned bits;
    bits = shift_of(size) - 12;
    low = (va >> 12) & ((64'h1 << bits) - 1);
    return (leaf_ppn & ~((64'h1 << bits) - 1)) | low;
  endfunction

  // Sign-extend a VA from the canonical bit of a mode
  function automatic longint unsigned canon(longint unsigned va, int unsigned s1mode);
    int unsigned bit_top;
    bit_top = s1mode == 1 ? 38 : s1mode == 2 ? 47 : 56;
    if (va[bit_top]) return va | ~((64'h1 << (bit_top + 1)) - 1);
    return va & ((64'h1 << (bit_top + 1)) - 1);
  endfunction

  // Hashed index fold
  function automatic longint unsigned hfold(longint unsigned x, int unsigned hlog2);
    longint unsigned r;
    longint unsigned mask;
    if (hlog2 == 0) return 0;
    mask = (64'h1 << hlog2) - 1;
    r = 0;
    for (int b = 0; b < 64; b += int'(hlog2)) r ^= (x >> b) & mask;
    return r;
  endfunction

  function automatic longint unsigned hash_index(longint unsigned va, int unsigned size,
                                                 int unsigned ctxid, int unsigned hlog2);
    longint unsigned vpn;
    vpn = (va & ((64'h1 << 57) - 1)) >> shift_of(size);
    return hfold(vpn, hlog2) ^ hfold(64'(ctxid), hlog2);
  endfunction

  // Hashed tbl with its overflow area
  function automatic ctx_t new_hashed_ctx(int unsigned id, int unsigned hlog2, int unsigned hbound,
                                          int unsigned hnprobe, bit [14:0] horder, bit adue,
                                          bit umode);
    ctx_t c;
    int unsigned buckets;
    c = ctx_default();
    c.s1mode = ALB_S1_HASHED;
    c.s1adue = adue;
    c.umode = umode;
    c.asid = 16'(id + 1);
    c.hlog2 = hlog2;
    c.hbound = hbound;
    c.hnprobe = hnprobe;
    c.horder = horder;
    buckets = 1 << hlog2;
    c.hbase = next_hash >> 12;
    for (int unsigned i = 0; i < (buckets + 64) * 8; i++) mem_write(next_hash + 8 * i, 0);
    next_hash += ((64'(buckets + 64) * 64 + 4095) / 4096) * 4096 + 4096;
    write_ctx(id, c);
    return c;
  endfunction

  function automatic longint unsigned bucket_addr(ctx_t c, longint unsigned index);
    return (c.hbase << 12) + 64 * index;
  endfunction

  function automatic longint unsigned bucket_next(ctx_t c, longint unsigned index);
    longint unsigned next;
    next = 0;
    for (int e = 0; e < 4; e++) next |= ((mem_read(bucket_addr(c, index) + 16 * e) >> 56) & 8'hFF) << (8 * e);
    return next;
  endfunction

  function automatic void bucket_set_next(ctx_t c, longint unsigned index, longint unsigned next);
    longint unsigned addr;
    longint unsigned word;
    for (int e = 0; e < 4; e++) begin
      addr = bucket_addr(c, index) + 16 * e;
      word = mem_read(addr) & 64'h00FF_FFFF_FFFF_FFFF;
      mem_write(addr, word | (((next >> (8 * e)) & 8'hFF) << 56));
    end
  endfunction

  // Place a hashed entry, chaining overflow buckets from the end of the array
  function automatic void hash_insert(ctx_t c, int unsigned ctxid, longint unsigned va,
                                      int unsigned size, longint unsigned ppn, bit [7:0] flags,
                                      inout longint unsigned overflow_next);
    longint unsigned index;
    longint unsigned addr;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned next;
    longint unsigned tag;
    index = hash_index(va, size, ctxid, c.hlog2);
    tag = (va & ((64'h1 << 57) - 1)) >> shift_of(size);
    for (int hop = 0; hop < 64; hop++) begin
      for (int e = 0; e < 4; e++) begin
        addr = bucket_addr(c, index) + 16 * e;
        lo = mem_read(addr);
        if (!lo[0]) begin
          lo = (lo & 64'hFF00_0000_0000_0000) | 64'(flags) | (64'(size) << 8) |
               ((ppn & 64'hFFF_FFFF_FFFF) << 12);
          hi = 64'(ctxid & 16'hFFFF) | ((tag & ((64'h1 << 45) - 1)) << 16);
          mem_write(addr, lo);
          mem_write(addr + 8, hi);
          return;
        end
      end
      next = bucket_next(c, index);
      if (next[31]) begin
        index = next & 64'hFF_FFFF;
      end else begin
        next = overflow_next;
        overflow_next++;
        bucket_set_next(c, index, next | (64'h1 << 31));
        index = next;
      end
    end
    tb_fail("builder: hashed chain too long");
  endfunction

endpackage
