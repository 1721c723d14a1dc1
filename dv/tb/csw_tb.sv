// Top-level testbench of the switch

module csw_tb;
  import csw_pkg::*;
  import csw_tb_pkg::*;

  parameter int NUM_PORTS = 16;
  parameter int VCS_PER_CLASS = 2;
  parameter int FLIT_W = 512;
  parameter int FABRIC = 0;
  parameter int SF_ENTRIES = 131072;
  parameter int NUM_AGENTS = 16;

  logic              clk_i;
  logic              rst_ni;
  logic              link_ready_o  [NUM_PORTS];
  logic              link_ready_i  [NUM_PORTS];
  logic              rx_valid_i    [NUM_PORTS];
  logic [FLIT_W-1:0] rx_data_i     [NUM_PORTS];
  side_t             rx_side_i     [NUM_PORTS];
  logic              rx_crd_valid_o[NUM_PORTS];
  crd_t              rx_crd_o      [NUM_PORTS];
  logic              tx_valid_o    [NUM_PORTS];
  logic [FLIT_W-1:0] tx_data_o     [NUM_PORTS];
  side_t             tx_side_o     [NUM_PORTS];
  logic              tx_crd_valid_i[NUM_PORTS];
  crd_t              tx_crd_i      [NUM_PORTS];
  logic [      15:0] paddr_i;
  logic              psel_i;
  logic              penable_i;
  logic              pwrite_i;
  logic [      31:0] pwdata_i;
  logic [       3:0] pstrb_i;
  logic [       2:0] pprot_i;
  logic [      31:0] prdata_o;
  logic              pready_o;
  logic              pslverr_o;
  logic              irq_o;

  csw_top #(
      .NUM_PORTS    (NUM_PORTS),
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .FLIT_W       (FLIT_W),
      .FABRIC       (FABRIC),
      .SF_ENTRIES   (SF_ENTRIES),
      .NUM_AGENTS   (NUM_AGENTS)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_ready_o  (link_ready_o),
      .link_ready_i  (link_ready_i),
      .rx_valid_i    (rx_valid_i),
      .rx_data_i     (rx_data_i),
      .rx_side_i     (rx_side_i),
      .rx_crd_valid_o(rx_crd_valid_o),
      .rx_crd_o      (rx_crd_o),
      .tx_valid_o    (tx_valid_o),
      .tx_data_o     (tx_data_o),
      .tx_side_o     (tx_side_o),
      .tx_crd_valid_i(tx_crd_valid_i),
      .tx_crd_i      (tx_crd_i),
      .paddr_i       (paddr_i),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o)
  );

  csw_cfg       cfg;
  csw_env       env;
  csw_tests_review test;
  string        test_name;
  longint       seed;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // Inputs change one time unit after the edge, outputs are sampled two
  // units before the next edge, so neither side races the other.
  task automatic apply_inputs();
    if (rst_ni === 1'b1 && !env.rst_n_cur && env.rst_fall_ns > 1.0) fall_reset_late();
    else rst_ni = env.rst_n_cur;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_valid_i[p] = env.port[p].drive.rx_valid;
      rx_data_i[p] = env.port[p].drive.rx_data[FLIT_W-1:0];
      rx_side_i[p] = env.port[p].drive.rx_side;
      tx_crd_valid_i[p] = env.port[p].drive.tx_crd_valid;
      tx_crd_i[p] = env.port[p].drive.tx_crd;
      if (link_ready_i[p] === 1'b1 && !env.port[p].drive.link_ready &&
          env.port[p].ready_fall_ns > 1.0) begin
        fall_ready_late(p);
      end else begin
        link_ready_i[p] = env.port[p].drive.link_ready;
      end
    end
    psel_i = env.apb.drive.psel;
    penable_i = env.apb.drive.penable;
    pwrite_i = env.apb.drive.pwrite;
    paddr_i = env.apb.drive.paddr;
    pwdata_i = env.apb.drive.pwdata;
  endtask

  // Falls placed later in the cycle than the other inputs, for the tests
  // of the pins between clock edges
  task automatic fall_reset_late();
    fork
      begin
        #(env.rst_fall_ns - 1.0);
        rst_ni = 1'b0;
      end
    join_none
  endtask

  task automatic fall_ready_late(int p);
    fork
      begin
        #(env.port[p].ready_fall_ns - 1.0);
        link_ready_i[p] = 1'b0;
      end
    join_none
  endtask

  task automatic sample_outputs();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.pin_out[p].tx_valid = tx_valid_o[p];
      env.pin_out[p].tx_data = '0;
      env.pin_out[p].tx_data[FLIT_W-1:0] = tx_data_o[p];
      env.pin_out[p].tx_side = tx_side_o[p];
      env.pin_out[p].rx_crd_valid = rx_crd_valid_o[p];
      env.pin_out[p].rx_crd = rx_crd_o[p];
      env.pin_out[p].link_ready = link_ready_o[p];
    end
    env.apb_out.pready = pready_o;
    env.apb_out.pslverr = pslverr_o;
    env.apb_out.prdata = prdata_o;
    env.irq = irq_o;
  endtask

  task automatic cycle_loop();
    forever begin
      @(posedge clk_i);
      #1;
      apply_inputs();
      #7;
      sample_outputs();
      env.step();
    end
  endtask

  csw_clk_if u_clk_if (.clk(clk_i));

  // Port-facing outputs may change only at a rising edge of clk_i
  realtime last_edge;
  always @(posedge clk_i) last_edge = $realtime;

  function automatic void pin_moved(string name, int p = -1);
    string pin = (p < 0) ? name : $sformatf("%s[%0d]", name, p);
    if (env == null || !env.pin_watch || $realtime == last_edge) return;
    env.pin_faults++;
    if (!env.pin_moved_ports.exists(name)) env.pin_moved_ports[name] = '0;
    if (p >= 0) env.pin_moved_ports[name][p] = 1'b1;
    if (env.pin_faults <= 20) begin
      csw_log::error($sformatf("pin %s changed at %0.3f ns in cycle %0d, %0.3f ns after the rising edge of clk_i",
                               pin, $realtime, env.cycle, $realtime - last_edge));
    end
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pin_watch
    always @(tx_valid_o[p]) pin_moved("tx_valid_o", p);
    always @(tx_data_o[p]) pin_moved("tx_data_o", p);
    always @(tx_side_o[p]) pin_moved("tx_side_o", p);
    always @(rx_crd_valid_o[p]) pin_moved("rx_crd_valid_o", p);
    always @(rx_crd_o[p]) pin_moved("rx_crd_o", p);
    always @(link_ready_o[p]) pin_moved("link_ready_o", p);
  end
  always @(prdata_o) pin_moved("prdata_o");
  always @(pready_o) pin_moved("pready_o");
  always @(pslverr_o) pin_moved("pslverr_o");
  always @(irq_o) pin_moved("irq_o");

  // Paths taken through the multistage fabric, for the all-pairs test
  bind csw_fab_elem csw_fab_mon #(
      .FLIT_W(FLIT_W)
  ) u_fab_mon (
      .clk_i    (clk_i),
      .in_meta_i(in_meta_i),
      .in_data_i(in_data_i)
  );
  // Every flit into each element, for the empty-bit test
  bind csw_fab_elem csw_fab_flit_mon u_fab_flit_mon (
      .clk_i    (clk_i),
      .in_meta_i(in_meta_i)
  );
  // Filter array errors are injected through a probe in every bank
  bind csw_sf_bank csw_tb_sf_probe u_sf_probe (.clk_i(clk_i));

  // Operations taken by each slice core, for the filter rate tests
  bind csw_slice_core csw_tb_sf_pass_probe #(
      .SLICE(SLICE)
  ) u_sf_pass_probe (
      .clk_i      (clk_i),
      .upd_valid_i(upd_op_i.valid),
      .upd_ready_i(upd_ready_o),
      .snp_valid_i(snp_op_i.valid),
      .snp_ready_i(snp_ready_o),
      .lkp_valid_i(lkp_op_i.valid),
      .lkp_ready_i(lkp_ready_o),
      .lkp_addr_i (lkp_op_i.hdr.addr)
  );

  initial begin
    // Reset falls after time zero, so the asynchronous reset sees an edge
    rst_ni = 1'b1;
    paddr_i = '0;
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    pwdata_i = '0;
    pstrb_i = 4'hF;
    pprot_i = 3'h0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      link_ready_i[p] = 1'b0;
      rx_valid_i[p] = 1'b0;
      rx_data_i[p] = '0;
      rx_side_i[p] = '0;
      tx_crd_valid_i[p] = 1'b0;
      tx_crd_i[p] = '0;
    end

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    cfg = new(NUM_PORTS, VCS_PER_CLASS, FLIT_W, FABRIC, SF_ENTRIES, NUM_AGENTS);
    cfg.filter_present = SF_ENTRIES != 0;
    env = new(cfg, seed);
    $display("TEST %s build %s seed %0d", test_name, cfg.name, seed);

    #1 rst_ni = 1'b0;
    fork
      cycle_loop();
    join_none
    test = new(env, u_clk_if, test_name, seed);
    test.run_test(test_name);
    test.finish_test();
  end
endmodule
