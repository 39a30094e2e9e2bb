// Register port tests

  // Run one transfer with its own strobes and return the access phase's read data and error.
  // Nothing is reported to the model, so a caller that writes a mapped register reports it.
  task automatic apb_xfer(bit [11:0] addr, bit write, bit [31:0] wdata, bit [3:0] strobe,
                          output bit [31:0] rdata, output bit slverr);
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= wdata;
    apb_pstrb <= write ? strobe : 4'h0;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    if (apb_pready !== 1'b1) tb_fail($sformatf("APB: PREADY low in the access phase at %h", addr));
    rdata = apb_prdata;
    slverr = apb_pslverr;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    apb_pstrb <= 4'h0;
  endtask

  // Read a mapped register and compare it with its expected value
  task automatic expect_reg(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    bit slverr;
    apb_xfer(addr, 1'b0, '0, 4'h0, value, slverr);
    if (slverr) tb_fail($sformatf("%s: PSLVERR on the read of %h", what, addr));
    if (value !== expected)
      tb_fail($sformatf("%s: register %h reads %h, expected %h", what, addr, value, expected));
  endtask

  function automatic bit [31:0] clamp(bit [31:0] value, bit [31:0] low, bit [31:0] high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Check that CTX_NUM stores 0 to 65536 and a larger write as 65536
  task automatic apb_ctx_num_store();
    bit [31:0] value[$];
    bit [31:0] expected;
    $display("[%0d] apb_regs: CTX_NUM writes", cycle_now);
    bring_up(64, 0);
    expect_reg(ALB_REG_CTX_NUM, 32'd64, "CTX_NUM after configure");
    value = '{32'h0001_0001, 32'h0001_8000, 32'h0001_FFFF, 32'h0001_0000, 32'h0000_0000, 32'h0000_0001,
              32'h0000_FFFF, 32'h0000_8000};
    value.push_back(32'(brand(65536)));
    value.push_back(32'h0001_0001 + 32'(brand(65535)));
    foreach (value[k]) begin
      expected = value[k] > ALB_CTX_NUM_MAX ? ALB_CTX_NUM_MAX : value[k];
      apb_write(ALB_REG_CTX_NUM, value[k]);
      expect_reg(ALB_REG_CTX_NUM, expected, $sformatf("CTX_NUM written with %h", value[k]));
    end
  endtask

  // Check that context IDs below the stored CTX_NUM translate and the others get a context fault
  task automatic apb_ctx_num_bound(bit [31:0] written);
    bit [31:0] stored;
    int unsigned id[$];
    longint unsigned va;
    stored = written > ALB_CTX_NUM_MAX ? ALB_CTX_NUM_MAX : written;
    $display("[%0d] apb_regs: CTX_NUM %h, context IDs around %0d", cycle_now, written, stored);

    // Reset to empty the context cache, in place of INVAL ALL
    bring_up(written, 1);
    expect_reg(ALB_REG_CTX_NUM, stored, $sformatf("CTX_NUM written with %h", written));

    // Pick IDs on both sides of the bound, and both ends of the ID range
    id = '{0, 1, 65534, 65535};
    for (int d = -2; d <= 1; d++)
      if (longint'(stored) + d >= 0 && longint'(stored) + d <= 65535) id.push_back(int'(stored) + d);
    foreach (id[k]) write_ctx(id[k], ctx_default());

    // Send each ID twice from different clients, expecting a bare translation or a context fault
    for (int round = 0; round < 2; round++)
      foreach (id[k]) begin
        va = brand64() & 64'h00FF_FFFF_FFFF_FFFF;
        if (id[k] < stored) send_expect(rr_client(), id[k], va, brand(3), 0, va[55:12]);
        else send_expect(rr_client(), id[k], va, brand(3), ALB_FAULT_CONTEXT, 0);
      end
    wait_idle($sformatf("CTX_NUM %0d", stored));
  endtask

  // Check that every log2 field clamps to its range and clears its ring's indexes
  task automatic apb_log2_field(string name, bit [11:0] log2_addr, bit [11:0] index_addr,
                                bit [11:0] other_addr, int unsigned low, int unsigned high);
    int unsigned value[$];
    bit [31:0] expected;
    value = '{0, 1, 2, 3, 9, 15, 16, 17, 24, 31};
    value.push_back(brand(32));
    foreach (value[k]) begin
      expected = clamp(32'(value[k]), 32'(low), 32'(high));
      apb_write(index_addr, 32'h0000_0003 + 32'(brand(8)));
      apb_write(log2_addr, 32'(value[k]));
      expect_reg(log2_addr, expected, $sformatf("%s written with %0d", name, value[k]));
      expect_reg(index_addr, 32'h0, $sformatf("%s written with %0d, own index", name, value[k]));
      expect_reg(other_addr, 32'h0, $sformatf("%s written with %0d, block's index", name, value[k]));
    end
  endtask

  // Check the reset values and ranges of the fields with a stated range
  task automatic apb_ranges();
    int unsigned value[$];
    bit [31:0] word;
    bit [3:0] limit;
    bit [3:0] weight;
    $display("[%0d] apb_regs: reset values and field ranges", cycle_now);
    client_setup(0, 15, 100, 100);
    reset_block(8);

    // Check the reset values
    expect_reg(ALB_REG_CTX_NUM, 32'h0, "CTX_NUM reset");
    expect_reg(ALB_REG_CMDQ_LOG2, 32'(ALB_CMDQ_LOG2_RESET), "CMDQ_LOG2 reset");
    expect_reg(ALB_REG_FQ_LOG2, 32'(ALB_FQ_LOG2_RESET), "FQ_LOG2 reset");
    expect_reg(ALB_REG_PRQ_LOG2, 32'(ALB_PRQ_LOG2_RESET), "PRQ_LOG2 reset");
    expect_reg(ALB_REG_PRQ_LIMIT, 32'(ALB_PRQ_LIMIT_RESET), "PRQ_LIMIT reset");
    expect_reg(ALB_REG_CLIENT_EN, 32'(ALB_CLIENT_EN_RESET), "CLIENT_EN reset");
    for (int i = 0; i < ALB_NCLI; i++)
      expect_reg(12'(ALB_REG_CLIENT_CFG0 + 4 * i),
                 (32'(ALB_CCFG_WEIGHT_RESET) << ALB_CCFG_WEIGHT_LO) | 32'(ALB_CCFG_LIMIT_RESET),
                 $sformatf("CLIENT_CFG%0d reset", i));

    // Clamp the ring sizes, with every ring disabled and idle
    apb_log2_field("CMDQ_LOG2", ALB_REG_CMDQ_LOG2, ALB_REG_CMDQ_TAIL, ALB_REG_CMDQ_HEAD, ALB_CMDQ_LOG2_MIN,
                   ALB_CMDQ_LOG2_MAX);
    apb_log2_field("FQ_LOG2", ALB_REG_FQ_LOG2, ALB_REG_FQ_HEAD, ALB_REG_FQ_TAIL, ALB_FQ_LOG2_MIN,
                   ALB_FQ_LOG2_MAX);
    apb_log2_field("PRQ_LOG2", ALB_REG_PRQ_LOG2, ALB_REG_PRQ_HEAD, ALB_REG_PRQ_TAIL, ALB_PRQ_LOG2_MIN,
                   ALB_PRQ_LOG2_MAX);

    // Ignore the page-request ring's size and base while the ring is enabled
    apb_write(ALB_REG_PRQ_LOG2, 32'd4);
    apb_write(ALB_REG_PRQ_BASE_LO, 32'h0010_0000);
    apb_write(ALB_REG_PRQ_HEAD, 32'd5);
    apb_write(ALB_REG_PRQ_CTRL, 32'h1);
    value = '{0, 3, 31};
    foreach (value[k]) begin
      apb_write(ALB_REG_PRQ_LOG2, 32'(value[k]));
      expect_reg(ALB_REG_PRQ_LOG2, 32'd4, $sformatf("PRQ_LOG2 written with %0d while enabled", value[k]));
      expect_reg(ALB_REG_PRQ_HEAD, 32'd5, $sformatf("PRQ_LOG2 written with %0d while enabled, PRQ_HEAD", value[k]));
    end
    apb_write(ALB_REG_PRQ_BASE_LO, 32'h0020_0000);
    expect_reg(ALB_REG_PRQ_BASE_LO, 32'h0010_0000, "PRQ_BASE_LO written while enabled");
    apb_write(ALB_REG_PRQ_CTRL, 32'h0);
    expect_reg(ALB_REG_PRQ_STATUS, 32'h0, "PRQ_STATUS after the disable");
    apb_write(ALB_REG_PRQ_LOG2, 32'd0);
    expect_reg(ALB_REG_PRQ_LOG2, 32'(ALB_PRQ_LOG2_MIN), "PRQ_LOG2 written with 0 after the disable");
    expect_reg(ALB_REG_PRQ_HEAD, 32'h0, "PRQ_LOG2 written with 0 after the disable, PRQ_HEAD");

    // Clamp PRQ_LIMIT to 64
    value = '{0, 1, 31, 32, 63, 64, 65, 100, 127};
    value.push_back(brand(128));
    foreach (value[k]) begin
      apb_write(ALB_REG_PRQ_LIMIT, 32'(value[k]));
      expect_reg(ALB_REG_PRQ_LIMIT, clamp(32'(value[k]), 0, ALB_PRQ_LIMIT_MAX),
                 $sformatf("PRQ_LIMIT written with %0d", value[k]));
    end

    // Store every LIMIT and WEIGHT value of 0 to 15, and nothing outside the two fields
    for (int i = 0; i < ALB_NCLI; i++) begin
      limit = 4'(i + brand(2) * 7);
      weight = 4'(15 - i);
      client_cfg(i, limit, weight);
      expect_reg(12'(ALB_REG_CLIENT_CFG0 + 4 * i), (32'(weight) << ALB_CCFG_WEIGHT_LO) | 32'(limit),
                 $sformatf("CLIENT_CFG%0d written with LIMIT %0d WEIGHT %0d", i, limit, weight));
    end
    for (int i = 0; i < ALB_NCLI; i += 5) begin
      apb_write(12'(ALB_REG_CLIENT_CFG0 + 4 * i), 32'hFFFF_FFFF);
      u_cli.limit[i] = 15;
      expect_reg(12'(ALB_REG_CLIENT_CFG0 + 4 * i), 32'h0000_0F0F,
                 $sformatf("CLIENT_CFG%0d written with ffffffff", i));
    end
    reset_block(8);
  endtask

  // Offsets that no register decodes, with bits 1:0 clear
  function automatic bit apb_mapped(bit [11:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr >= ALB_REG_CLIENT_CFG0 && addr < ALB_REG_CLIENT_CFG0 + 4 * ALB_NCLI) return 1'b1;
    case (addr)
      ALB_REG_ID, ALB_REG_CTRL, ALB_REG_STATUS, ALB_REG_CTX_BASE_LO, ALB_REG_CTX_BASE_HI, ALB_REG_CTX_NUM,
      ALB_REG_CMDQ_BASE_LO, ALB_REG_CMDQ_BASE_HI, ALB_REG_CMDQ_LOG2, ALB_REG_CMDQ_HEAD, ALB_REG_CMDQ_TAIL,
      ALB_REG_CMDQ_CTRL, ALB_REG_CMDQ_STATUS, ALB_REG_FQ_BASE_LO, ALB_REG_FQ_BASE_HI, ALB_REG_FQ_LOG2,
      ALB_REG_FQ_HEAD, ALB_REG_FQ_TAIL, ALB_REG_FQ_CTRL, ALB_REG_FQ_STATUS, ALB_REG_IRQ_STATUS,
      ALB_REG_IRQ_ENABLE, ALB_REG_CLIENT_EN, ALB_REG_PRQ_BASE_LO, ALB_REG_PRQ_BASE_HI, ALB_REG_PRQ_LOG2,
      ALB_REG_PRQ_HEAD, ALB_REG_PRQ_TAIL, ALB_REG_PRQ_CTRL, ALB_REG_PRQ_STATUS, ALB_REG_PRQ_LIMIT:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Read every unaligned offset of the map and a set of unmapped aligned ones
  task automatic apb_unmapped_reads();
    bit [11:0] addr[$];
    bit [31:0] value;
    bit slverr;
    int unsigned with_data;
    int unsigned without_error;
    $display("[%0d] apb_regs: reads of unmapped offsets", cycle_now);

    // Give the registers nonzero contents first
    bring_up(64, 1);
    apb_write(ALB_REG_IRQ_ENABLE, 32'hF);
    apb_write(ALB_REG_FQ_LOG2, 32'h5);
    apb_write(ALB_REG_PRQ_LIMIT, 32'h11);

    for (int a = 0; a < 12'h100; a++)
      if (a[1:0] != 2'b00) addr.push_back(12'(a));
    addr.push_back(12'hFFD);
    addr.push_back(12'hFFE);
    addr.push_back(12'hFFF);
    for (int a = 0; a < 12'h100; a += 4)
      if (!apb_mapped(12'(a))) addr.push_back(12'(a));
    addr.push_back(12'h100);
    addr.push_back(12'h800);
    addr.push_back(12'hFFC);

    with_data = 0;
    without_error = 0;
    foreach (addr[k]) begin
      apb_xfer(addr[k], 1'b0, '0, 4'h0, value, slverr);
      if (value != 0) begin
        with_data++;
        tb_fail_kind("apb_unmapped_data", $sformatf("APB read of unmapped offset %h returned %h, expected 0",
                                                    addr[k], value));
      end
      if (slverr !== 1'b1) begin
        without_error++;
        tb_fail_kind("apb_unmapped_slverr", $sformatf("APB read of unmapped offset %h with PSLVERR %b, expected 1",
                                                      addr[k], slverr));
      end
    end
    $display("[%0d] apb_regs: %0d unmapped reads, %0d returned data, %0d without PSLVERR", cycle_now, addr.size(),
             with_data, without_error);
  endtask

  // Write unaligned offsets and check that the register of the aligned offset keeps its value
  task automatic apb_unmapped_writes();
    bit [11:0] addr[$];
    bit [31:0] data[$];
    bit [3:0] strobe[$];
    bit [11:0] aligned;
    bit [31:0] prior;
    bit [31:0] after;
    bit [31:0] value;
    bit slverr;
    int unsigned changed;
    int unsigned without_error;
    $display("[%0d] apb_regs: writes to unmapped offsets", cycle_now);
    bring_up(64, 1);
    apb_write(ALB_REG_PRQ_LIMIT, 32'h11);

    // Pick directed cases, then draw more across the map
    addr = '{12'h065, 12'h005, 12'h019, 12'h01A, 12'h02B, 12'h04E, 12'h071, 12'h083, 12'h0BD, 12'h0CD, 12'h0DD,
             12'h0DF};
    data = '{32'hF, 32'h0, 32'h0, 32'h0, 32'h5, 32'h7, 32'h0, 32'h0F0F, 32'h0F0F, 32'h3, 32'h7F, 32'hFFFF_FFFF};
    foreach (addr[k]) strobe.push_back(4'hF);
    for (int k = 0; k < 8; k++) begin
      // Leave out the enables and the command tail, whose writes would start traffic
      do aligned = 12'(4 * brand(64));
      while (!apb_mapped(aligned) || aligned inside {ALB_REG_CMDQ_TAIL, ALB_REG_CMDQ_CTRL, ALB_REG_FQ_CTRL,
                                                      ALB_REG_PRQ_CTRL});
      addr.push_back(aligned | 12'(1 + brand(3)));
      data.push_back(32'(brand64()));
      strobe.push_back(k < 4 ? 4'hF : 4'(1 + brand(15)));
    end

    changed = 0;
    without_error = 0;
    foreach (addr[k]) begin
      aligned = {addr[k][11:2], 2'b00};
      apb_xfer(aligned, 1'b0, '0, 4'h0, prior, slverr);
      apb_xfer(addr[k], 1'b1, data[k], strobe[k], value, slverr);
      if (slverr !== 1'b1) begin
        without_error++;
        tb_fail_kind("apb_unmapped_write_slverr",
                     $sformatf("APB write of %h to unmapped offset %h with PSLVERR %b, expected 1", data[k], addr[k],
                               slverr));
      end
      apb_xfer(aligned, 1'b0, '0, 4'h0, after, slverr);
      if (after != prior) begin
        changed++;
        tb_fail_kind("apb_unmapped_write_effect",
                     $sformatf("APB write of %h strobes %b to unmapped offset %h changed register %h from %h to %h",
                               data[k], strobe[k], addr[k], aligned, prior, after));
      end
    end
    $display("[%0d] apb_regs: %0d unmapped writes, %0d changed a register, %0d without PSLVERR", cycle_now,
             addr.size(), changed, without_error);

    // Drop whatever the writes may have changed before the next part
    reset_block(8);
  endtask

  task automatic t_apb_regs();
    string part;
    bit [31:0] bound[$];
    part = knob_s("PART", "all");
    if (part == "all" || part == "ranges") apb_ranges();
    if (part == "all" || part == "ctx_num") begin
      apb_ctx_num_store();
      bound = '{32'(2 + brand(120)), 32'h0, 32'h1, 32'h0000_FFFF, 32'h0001_0000, 32'h0001_8000};
      foreach (bound[k]) apb_ctx_num_bound(bound[k]);
    end
    if (part == "all" || part == "unaligned") begin
      apb_unmapped_reads();
      apb_unmapped_writes();
    end
  endtask

  initial begin : run_apb_regs
    wait (test_go);
    if (test_name == "apb_regs") begin
      test_found = 1'b1;
      t_apb_regs();
      test_done = 1'b1;
    end
  end
