module ysr_top_replay_tb;

  import ysr_pkg::*;

  localparam realtime Period = 2ns;
  localparam int InputFields = 29;
  localparam int OutputFields = 35;
  localparam int ShownMismatches = 20;
  localparam int CompareW = 1024;

  // must match the header written by the recorder in ysr_top_tb
  localparam string RecordFields = {
    "clk rst_n s_axil_awaddr s_axil_awprot s_axil_awvalid s_axil_wdata s_axil_wstrb s_axil_wvalid ",
    "s_axil_bready s_axil_araddr s_axil_arprot s_axil_arvalid s_axil_rready s_axis_rf_tdata s_axis_rf_tuser ",
    "s_axis_rf_tlast s_axis_rf_tvalid fire_ready m_axi_awready m_axi_wready m_axi_bid m_axi_bresp m_axi_bvalid ",
    "m_axi_arready m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast m_axi_rvalid | ",
    "irq s_axil_awready s_axil_wready s_axil_bresp s_axil_bvalid s_axil_arready s_axil_rdata s_axil_rresp ",
    "s_axil_rvalid s_axis_rf_tready fire_valid fire_ctx fire_angle m_axi_awid m_axi_awaddr m_axi_awlen ",
    "m_axi_awsize m_axi_awburst m_axi_awcache m_axi_awprot m_axi_awvalid m_axi_wdata m_axi_wstrb m_axi_wlast ",
    "m_axi_wvalid m_axi_bready m_axi_arid m_axi_araddr m_axi_arlen m_axi_arsize m_axi_arburst m_axi_arcache ",
    "m_axi_arprot m_axi_arvalid m_axi_rready"
  };

  // ports
  logic                 clk;
  logic                 rst_n;
  logic                 irq;
  logic [AxilAddrW-1:0] s_axil_awaddr;
  logic [          2:0] s_axil_awprot;
  logic                 s_axil_awvalid;
  logic                 s_axil_awready;
  logic [AxilDataW-1:0] s_axil_wdata;
  logic [          3:0] s_axil_wstrb;
  logic                 s_axil_wvalid;
  logic                 s_axil_wready;
  logic [          1:0] s_axil_bresp;
  logic                 s_axil_bvalid;
  logic                 s_axil_bready;
  logic [AxilAddrW-1:0] s_axil_araddr;
  logic [          2:0] s_axil_arprot;
  logic                 s_axil_arvalid;
  logic                 s_axil_arready;
  logic [AxilDataW-1:0] s_axil_rdata;
  logic [          1:0] s_axil_rresp;
  logic                 s_axil_rvalid;
  logic                 s_axil_rready;
  logic [ AxiDataW-1:0] s_axis_rf_tdata;
  logic [  RfUserW-1:0] s_axis_rf_tuser;
  logic                 s_axis_rf_tlast;
  logic                 s_axis_rf_tvalid;
  logic                 s_axis_rf_tready;
  logic                 fire_valid;
  logic                 fire_ready;
  logic [     CtxW-1:0] fire_ctx;
  logic [   AngleW-1:0] fire_angle;
  logic [   AxiIdW-1:0] m_axi_awid;
  logic [ AxiAddrW-1:0] m_axi_awaddr;
  logic [          7:0] m_axi_awlen;
  logic [          2:0] m_axi_awsize;
  logic [          1:0] m_axi_awburst;
  logic [          3:0] m_axi_awcache;
  logic [          2:0] m_axi_awprot;
  logic                 m_axi_awvalid;
  logic                 m_axi_awready;
  logic [ AxiDataW-1:0] m_axi_wdata;
  logic [ AxiStrbW-1:0] m_axi_wstrb;
  logic                 m_axi_wlast;
  logic                 m_axi_wvalid;
  logic                 m_axi_wready;
  logic [   AxiIdW-1:0] m_axi_bid;
  logic [          1:0] m_axi_bresp;
  logic                 m_axi_bvalid;
  logic                 m_axi_bready;
  logic [   AxiIdW-1:0] m_axi_arid;
  logic [ AxiAddrW-1:0] m_axi_araddr;
  logic [          7:0] m_axi_arlen;
  logic [          2:0] m_axi_arsize;
  logic [          1:0] m_axi_arburst;
  logic [          3:0] m_axi_arcache;
  logic [          2:0] m_axi_arprot;
  logic                 m_axi_arvalid;
  logic                 m_axi_arready;
  logic [   AxiIdW-1:0] m_axi_rid;
  logic [ AxiDataW-1:0] m_axi_rdata;
  logic [          1:0] m_axi_rresp;
  logic                 m_axi_rlast;
  logic                 m_axi_rvalid;
  logic                 m_axi_rready;

  // recorded outputs
  logic                 expected_irq;
  logic                 expected_s_axil_awready;
  logic                 expected_s_axil_wready;
  logic [          1:0] expected_s_axil_bresp;
  logic                 expected_s_axil_bvalid;
  logic                 expected_s_axil_arready;
  logic [AxilDataW-1:0] expected_s_axil_rdata;
  logic [          1:0] expected_s_axil_rresp;
  logic                 expected_s_axil_rvalid;
  logic                 expected_s_axis_rf_tready;
  logic                 expected_fire_valid;
  logic [     CtxW-1:0] expected_fire_ctx;
  logic [   AngleW-1:0] expected_fire_angle;
  logic [   AxiIdW-1:0] expected_m_axi_awid;
  logic [ AxiAddrW-1:0] expected_m_axi_awaddr;
  logic [          7:0] expected_m_axi_awlen;
  logic [          2:0] expected_m_axi_awsize;
  logic [          1:0] expected_m_axi_awburst;
  logic [          3:0] expected_m_axi_awcache;
  logic [          2:0] expected_m_axi_awprot;
  logic                 expected_m_axi_awvalid;
  logic [ AxiDataW-1:0] expected_m_axi_wdata;
  logic [ AxiStrbW-1:0] expected_m_axi_wstrb;
  logic                 expected_m_axi_wlast;
  logic                 expected_m_axi_wvalid;
  logic                 expected_m_axi_bready;
  logic [   AxiIdW-1:0] expected_m_axi_arid;
  logic [ AxiAddrW-1:0] expected_m_axi_araddr;
  logic [          7:0] expected_m_axi_arlen;
  logic [          2:0] expected_m_axi_arsize;
  logic [          1:0] expected_m_axi_arburst;
  logic [          3:0] expected_m_axi_arcache;
  logic [          2:0] expected_m_axi_arprot;
  logic                 expected_m_axi_arvalid;
  logic                 expected_m_axi_rready;

  // a synthesized netlist has no parameter and keeps the build it was synthesized from
`ifdef YSR_LAYOUT_BUILD
  ysr_top #(
      .Cfg(YsrLayoutCfg)
  ) u_top (.*);
`else
  ysr_top u_top (.*);
`endif

  int record_file;
  int cycles = 0;
  int mismatches = 0;
  int recorded_cycles = -1;
  string record_name;
  string line;
  string words[$];
  logic recorded_clk;

  function automatic void split(string text, ref string words[$]);
    int start = 0;
    words.delete();
    for (int place = 0; place <= text.len(); place++) begin
      if (place == text.len() || text[place] inside {" ", "\t", "\n"}) begin
        if (place > start) begin
          words.push_back(text.substr(start, place - 1));
        end
        start = place + 1;
      end
    end
  endfunction

  function automatic void compare(string name, logic [CompareW-1:0] actual, logic [CompareW-1:0] expected);
    if ($isunknown(actual) || $isunknown(expected) || actual !== expected) begin
      mismatches++;
      if (mismatches <= ShownMismatches) begin
        $display("replay: mismatch in cycle %0d on %s: %0h, recorded %0h", cycles, name, actual, expected);
      end
    end
  endfunction

  function automatic void compare_outputs();
    compare("irq", irq, expected_irq);
    compare("s_axil_awready", s_axil_awready, expected_s_axil_awready);
    compare("s_axil_wready", s_axil_wready, expected_s_axil_wready);
    compare("s_axil_bvalid", s_axil_bvalid, expected_s_axil_bvalid);
    compare("s_axil_arready", s_axil_arready, expected_s_axil_arready);
    compare("s_axil_rvalid", s_axil_rvalid, expected_s_axil_rvalid);
    compare("s_axis_rf_tready", s_axis_rf_tready, expected_s_axis_rf_tready);
    compare("fire_valid", fire_valid, expected_fire_valid);
    compare("m_axi_awvalid", m_axi_awvalid, expected_m_axi_awvalid);
    compare("m_axi_wvalid", m_axi_wvalid, expected_m_axi_wvalid);
    compare("m_axi_bready", m_axi_bready, expected_m_axi_bready);
    compare("m_axi_arvalid", m_axi_arvalid, expected_m_axi_arvalid);
    compare("m_axi_rready", m_axi_rready, expected_m_axi_rready);

    // payloads only while the recorded valid is high
    if (expected_s_axil_bvalid === 1'b1) begin
      compare("s_axil_bresp", s_axil_bresp, expected_s_axil_bresp);
    end
    if (expected_s_axil_rvalid === 1'b1) begin
      compare("s_axil_rdata", s_axil_rdata, expected_s_axil_rdata);
      compare("s_axil_rresp", s_axil_rresp, expected_s_axil_rresp);
    end
    if (expected_fire_valid === 1'b1) begin
      compare("fire_ctx", fire_ctx, expected_fire_ctx);
      compare("fire_angle", fire_angle, expected_fire_angle);
    end
    if (expected_m_axi_awvalid === 1'b1) begin
      compare("m_axi_awid", m_axi_awid, expected_m_axi_awid);
      compare("m_axi_awaddr", m_axi_awaddr, expected_m_axi_awaddr);
      compare("m_axi_awlen", m_axi_awlen, expected_m_axi_awlen);
      compare("m_axi_awsize", m_axi_awsize, expected_m_axi_awsize);
      compare("m_axi_awburst", m_axi_awburst, expected_m_axi_awburst);
      compare("m_axi_awcache", m_axi_awcache, expected_m_axi_awcache);
      compare("m_axi_awprot", m_axi_awprot, expected_m_axi_awprot);
    end
    if (expected_m_axi_wvalid === 1'b1) begin
      compare("m_axi_wdata", m_axi_wdata, expected_m_axi_wdata);
      compare("m_axi_wstrb", m_axi_wstrb, expected_m_axi_wstrb);
      compare("m_axi_wlast", m_axi_wlast, expected_m_axi_wlast);
    end
    if (expected_m_axi_arvalid === 1'b1) begin
      compare("m_axi_arid", m_axi_arid, expected_m_axi_arid);
      compare("m_axi_araddr", m_axi_araddr, expected_m_axi_araddr);
      compare("m_axi_arlen", m_axi_arlen, expected_m_axi_arlen);
      compare("m_axi_arsize", m_axi_arsize, expected_m_axi_arsize);
      compare("m_axi_arburst", m_axi_arburst, expected_m_axi_arburst);
      compare("m_axi_arcache", m_axi_arcache, expected_m_axi_arcache);
      compare("m_axi_arprot", m_axi_arprot, expected_m_axi_arprot);
    end
  endfunction

  initial begin
    int fields;

    if (!$value$plusargs("ysr_record=%s", record_name)) begin
      $error("replay: no +ysr_record=FILE");
      $finish;
    end
    record_file = $fopen(record_name, "r");
    if (record_file == 0) begin
      $error("replay: cannot read %s", record_name);
      $finish;
    end
    if ($fgets(line, record_file) == 0 || line != {"# ", RecordFields, "\n"}) begin
      $error("replay: %s does not start with the field list of this testbench", record_name);
      $finish;
    end

    clk = 1'b0;
    while ($fgets(line, record_file) != 0) begin
      if (line.substr(0, 0) == "#") begin
        if ($sscanf(line, "# end %d", recorded_cycles) != 1) begin
          $error("replay: unreadable line after cycle %0d: %s", cycles, line);
          $finish;
        end
        break;
      end

      // inputs at the falling edge, which is now
      split(line, words);
      if (words.size() != InputFields + OutputFields + 1 || words[InputFields] != "|") begin
        $error("replay: unreadable line in cycle %0d (%0d words): %s", cycles, words.size(), line);
        $finish;
      end
      fields = 0;
      fields += $sscanf(words.pop_front(), "%h", recorded_clk);
      fields += $sscanf(words.pop_front(), "%h", rst_n);
      fields += $sscanf(words.pop_front(), "%h", s_axil_awaddr);
      fields += $sscanf(words.pop_front(), "%h", s_axil_awprot);
      fields += $sscanf(words.pop_front(), "%h", s_axil_awvalid);
      fields += $sscanf(words.pop_front(), "%h", s_axil_wdata);
      fields += $sscanf(words.pop_front(), "%h", s_axil_wstrb);
      fields += $sscanf(words.pop_front(), "%h", s_axil_wvalid);
      fields += $sscanf(words.pop_front(), "%h", s_axil_bready);
      fields += $sscanf(words.pop_front(), "%h", s_axil_araddr);
      fields += $sscanf(words.pop_front(), "%h", s_axil_arprot);
      fields += $sscanf(words.pop_front(), "%h", s_axil_arvalid);
      fields += $sscanf(words.pop_front(), "%h", s_axil_rready);
      fields += $sscanf(words.pop_front(), "%h", s_axis_rf_tdata);
      fields += $sscanf(words.pop_front(), "%h", s_axis_rf_tuser);
      fields += $sscanf(words.pop_front(), "%h", s_axis_rf_tlast);
      fields += $sscanf(words.pop_front(), "%h", s_axis_rf_tvalid);
      fields += $sscanf(words.pop_front(), "%h", fire_ready);
      fields += $sscanf(words.pop_front(), "%h", m_axi_awready);
      fields += $sscanf(words.pop_front(), "%h", m_axi_wready);
      fields += $sscanf(words.pop_front(), "%h", m_axi_bid);
      fields += $sscanf(words.pop_front(), "%h", m_axi_bresp);
      fields += $sscanf(words.pop_front(), "%h", m_axi_bvalid);
      fields += $sscanf(words.pop_front(), "%h", m_axi_arready);
      fields += $sscanf(words.pop_front(), "%h", m_axi_rid);
      fields += $sscanf(words.pop_front(), "%h", m_axi_rdata);
      fields += $sscanf(words.pop_front(), "%h", m_axi_rresp);
      fields += $sscanf(words.pop_front(), "%h", m_axi_rlast);
      fields += $sscanf(words.pop_front(), "%h", m_axi_rvalid);
      void'(words.pop_front());
      fields += $sscanf(words.pop_front(), "%h", expected_irq);
      fields += $sscanf(words.pop_front(), "%h", expected_s_axil_awready);
      fields += $sscanf(words.pop_front(), "%h", expected_s_axil_wready);
      fields += $sscanf(words.pop_front(), "%h", expected_s_axil_bresp);
      fields += $sscanf(words.pop_front(), "%h", expected_s_axil_bvalid);
      fields += $sscanf(words.pop_front(), "%h", expected_s_axil_arready);
      fields += $sscanf(words.pop_front(), "%h", expected_s_axil_rdata);
      fields += $sscanf(words.pop_front(), "%h", expected_s_axil_rresp);
      fields += $sscanf(words.pop_front(), "%h", expected_s_axil_rvalid);
      fields += $sscanf(words.pop_front(), "%h", expected_s_axis_rf_tready);
      fields += $sscanf(words.pop_front(), "%h", expected_fire_valid);
      fields += $sscanf(words.pop_front(), "%h", expected_fire_ctx);
      fields += $sscanf(words.pop_front(), "%h", expected_fire_angle);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_awid);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_awaddr);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_awlen);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_awsize);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_awburst);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_awcache);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_awprot);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_awvalid);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_wdata);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_wstrb);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_wlast);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_wvalid);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_bready);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_arid);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_araddr);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_arlen);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_arsize);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_arburst);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_arcache);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_arprot);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_arvalid);
      fields += $sscanf(words.pop_front(), "%h", expected_m_axi_rready);
      if (fields != InputFields + OutputFields || recorded_clk !== 1'b0) begin
        $error("replay: unreadable value in cycle %0d (%0d of %0d read): %s", cycles, fields,
               InputFields + OutputFields, line);
        $finish;
      end

      // compare a quarter period later, so that the inputs have passed through the zero-delay gates
      #(Period / 4);
      compare_outputs();
      cycles++;
      #(Period / 4) clk = 1'b1;
      #(Period / 2) clk = 1'b0;
    end
    $fclose(record_file);

    if (recorded_cycles < 0) begin
      $error("replay: %s ends after cycle %0d without its end line, so the record is cut short", record_name,
             cycles);
    end else if (recorded_cycles != cycles) begin
      $error("replay: %s holds %0d cycles, its end line gives %0d", record_name, cycles, recorded_cycles);
    end else if (mismatches != 0) begin
      $error("replay: %0d mismatches in %0d cycles", mismatches, cycles);
    end else begin
      $display("replay: pass, %0d cycles, no mismatch", cycles);
    end
    $finish;
  end

endmodule
