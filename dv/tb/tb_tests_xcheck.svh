// Cross-check tests, included in module tb

  // Load the cross-check image and send every listed VA through its context
  task automatic t_xcheck();
    string path;
    string kind;
    string mode;
    string only;
    int fd;
    int got;
    bit ended;
    longint unsigned addr;
    longint unsigned data;
    int unsigned write;
    longint unsigned roots[string];
    longint unsigned list_va[$];
    longint unsigned list_pa[$];
    bit list_fault[$];
    bit list_write[$];
    string list_mode[$];
    int unsigned sent[string];
    int unsigned words;
    ctx_t c;

    bring_up();
    path = knob_s("XCHECK_IMAGE", "build/xcheck/image.txt");
    only = knob_s("XMODE", "both");

    // Read the image, its roots and its check list
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_fail($sformatf("xcheck: cannot open %s (make xcheck-image writes it)", path));
      return;
    end
    ended = 0;
    words = 0;
    while (!ended && $fscanf(fd, "%s", kind) == 1) begin
      case (kind)
        "root": begin
          got = $fscanf(fd, "%s %h", mode, addr);
          if (got != 2) break;
          roots[mode] = addr;
        end
        "word": begin
          got = $fscanf(fd, "%h %h", addr, data);
          if (got != 2) break;
          mem_write(addr, data);
          words++;
        end
        "check", "fault": begin
          got = $fscanf(fd, "%s %h %h %d", mode, addr, data, write);
          if (got != 4) break;
          list_mode.push_back(mode);
          list_va.push_back(addr);
          list_pa.push_back(data);
          list_fault.push_back(kind == "fault");
          list_write.push_back(write != 0);
        end
        "end": ended = 1;
        default: begin
          tb_fail($sformatf("xcheck: unknown line kind %s in %s", kind, path));
          break;
        end
      endcase
    end
    $fclose(fd);
    if (!ended) begin
      tb_fail($sformatf("xcheck: %s is truncated or unreadable", path));
      return;
    end
    if (!roots.exists("sv39") || !roots.exists("sv48")) begin
      tb_fail($sformatf("xcheck: %s lacks a root of sv39 or sv48", path));
      return;
    end
    $display("[%0d] xcheck: %0d words, %0d VAs loaded from %s", cycle_now, words, list_va.size(), path);

    // Contexts 0 (Sv39) and 1 (Sv48) over the image's roots
    foreach (roots[m]) begin
      c = ctx_default();
      c.s1mode = 3'(mode_of(m));
      c.s1adue = 1;
      c.asid = 16'(c.s1mode);
      c.s1root = roots[m];
      write_ctx(m == "sv39" ? 0 : 1, c);
      sent[m] = 0;
    end

    // Send each VA and check it against the list and the model
    for (int i = 0; i < list_va.size(); i++) begin
      if (only != "both" && only != list_mode[i]) continue;
      send_expect(rr_client(), list_mode[i] == "sv39" ? 0 : 1, list_va[i], list_write[i] ? W : R,
                  list_fault[i] ? ALB_FAULT_PAGE : 0, list_pa[i] >> 12);
      sent[list_mode[i]]++;
    end
    if (sent["sv39"] + sent["sv48"] == 0) tb_fail($sformatf("xcheck: no VA of mode %s in the list", only));
    wait_idle("xcheck");
    $display("[%0d] xcheck: sv39 %0d VAs, sv48 %0d VAs sent", cycle_now, sent["sv39"], sent["sv48"]);
  endtask

  initial begin : run_xcheck
    wait (test_go);
    if (test_name == "xcheck") begin
      test_found = 1'b1;
      t_xcheck();
      test_done = 1'b1;
    end
  end
