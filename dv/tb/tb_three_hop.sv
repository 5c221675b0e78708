// =============================================================================
// tb_three_hop.sv : three chained Chamois-TM instances
// =============================================================================

module tb_three_hop_dut #(
    parameter cht_pkg::cht_cfg_t CFG = cht_pkg::CHT_SMALL
) (
    cht_tb_if tbi
);
  import cht_pkg::*;

  localparam int P = CFG.ports;
  localparam int NUM_TQ = tx_queues(CFG);

  logic [P-1:0]                  s_axis_tready;
  logic [P-1:0]                  m_axis_tvalid;
  logic [P-1:0][AXIS_DATA_W-1:0] m_axis_tdata;
  logic [P-1:0][AXIS_KEEP_W-1:0] m_axis_tkeep;
  logic [P-1:0]                  m_axis_tlast;
  logic [P-1:0]                  m_axis_tuser;
  logic [P-1:0]                  s_axis_pre_tready;
  logic [P-1:0]                  m_axis_pre_tvalid;
  logic [P-1:0][AXIS_DATA_W-1:0] m_axis_pre_tdata;
  logic [P-1:0][AXIS_KEEP_W-1:0] m_axis_pre_tkeep;
  logic [P-1:0]                  m_axis_pre_tlast;
  logic [P-1:0]                  m_axis_pre_tuser;
  logic [P-1:0]                  hold_request;

  cht_tm #(
      .CFG(CFG)
  ) u_dut (
      .clk              (tbi.clk),
      .rst_n            (tbi.rst_n),
      .desc_valid       (tbi.desc_valid),
      .desc_ready       (tbi.desc_ready),
      .desc             (tbi.desc),
      .rdreq_valid      (tbi.rdreq_valid),
      .rdreq_ready      (tbi.rdreq_ready),
      .rdreq            (tbi.rdreq),
      .discard_valid    (tbi.discard_valid),
      .discard_ready    (tbi.discard_ready),
      .discard          (tbi.discard),
      .s_axis_tvalid    (tbi.s_axis_tvalid[P-1:0]),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (tbi.s_axis_tdata[P-1:0]),
      .s_axis_tkeep     (tbi.s_axis_tkeep[P-1:0]),
      .s_axis_tlast     (tbi.s_axis_tlast[P-1:0]),
      .s_axis_tuser     (tbi.s_axis_tuser[P-1:0]),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (tbi.m_axis_tready[P-1:0]),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tuser     (m_axis_tuser),
      .s_axis_pre_tvalid(tbi.s_axis_pre_tvalid[P-1:0]),
      .s_axis_pre_tready(s_axis_pre_tready),
      .s_axis_pre_tdata (tbi.s_axis_pre_tdata[P-1:0]),
      .s_axis_pre_tkeep (tbi.s_axis_pre_tkeep[P-1:0]),
      .s_axis_pre_tlast (tbi.s_axis_pre_tlast[P-1:0]),
      .s_axis_pre_tuser (tbi.s_axis_pre_tuser[P-1:0]),
      .m_axis_pre_tvalid(m_axis_pre_tvalid),
      .m_axis_pre_tready(tbi.m_axis_pre_tready[P-1:0]),
      .m_axis_pre_tdata (m_axis_pre_tdata),
      .m_axis_pre_tkeep (m_axis_pre_tkeep),
      .m_axis_pre_tlast (m_axis_pre_tlast),
      .m_axis_pre_tuser (m_axis_pre_tuser),
      .hold_request     (hold_request),
      .local_time       (tbi.local_time),
      .sync_time        (tbi.sync_time),
      .sync_time_valid  (tbi.sync_time_valid),
      .pclk             (tbi.pclk),
      .presetn          (tbi.presetn),
      .psel             (tbi.psel),
      .penable          (tbi.penable),
      .pwrite           (tbi.pwrite),
      .paddr            (tbi.paddr),
      .pwdata           (tbi.pwdata),
      .pstrb            (tbi.pstrb),
      .pprot            (tbi.pprot),
      .prdata           (tbi.prdata),
      .pready           (tbi.pready),
      .pslverr          (tbi.pslverr),
      .irq              (tbi.irq)
  );

  assign tbi.s_axis_tready     = MAX_PORTS'(s_axis_tready);
  assign tbi.m_axis_tvalid     = MAX_PORTS'(m_axis_tvalid);
  assign tbi.m_axis_tlast      = MAX_PORTS'(m_axis_tlast);
  assign tbi.m_axis_tuser      = MAX_PORTS'(m_axis_tuser);
  assign tbi.s_axis_pre_tready = MAX_PORTS'(s_axis_pre_tready);
  assign tbi.m_axis_pre_tvalid = MAX_PORTS'(m_axis_pre_tvalid);
  assign tbi.m_axis_pre_tlast  = MAX_PORTS'(m_axis_pre_tlast);
  assign tbi.m_axis_pre_tuser  = MAX_PORTS'(m_axis_pre_tuser);
  assign tbi.hold_request      = MAX_PORTS'(hold_request);

  always_comb begin
    tbi.m_axis_tdata = '0;
    tbi.m_axis_tkeep = '0;
    tbi.m_axis_pre_tdata = '0;
    tbi.m_axis_pre_tkeep = '0;
    for (int p = 0; p < P; p++) begin
      tbi.m_axis_tdata[p]     = m_axis_tdata[p];
      tbi.m_axis_tkeep[p]     = m_axis_tkeep[p];
      tbi.m_axis_pre_tdata[p] = m_axis_pre_tdata[p];
      tbi.m_axis_pre_tkeep[p] = m_axis_pre_tkeep[p];
    end
  end

  assign tbi.init_done     = u_dut.init_done;
  assign tbi.release_valid = u_dut.release_valid;
  assign tbi.release_ready = u_dut.release_ready;
  assign tbi.release_entry = u_dut.release_entry;
  assign tbi.dequeue_valid = u_dut.dequeue_valid;
  assign tbi.dequeue_ready = u_dut.dequeue_ready;
  assign tbi.dequeue       = u_dut.dequeue;
  assign tbi.tq_nonempty   = (MAX_PORTS * NUM_TC)'(u_dut.tq_nonempty);
  assign tbi.enq_valid     = u_dut.filter_enq_valid;
  assign tbi.enq_ready     = u_dut.filter_enq_ready;

endmodule

module tb_three_hop;
  import cht_pkg::*;

  // ===========================================================================
  // Build and clocks
  // ===========================================================================

`ifdef CHT_BUILD_LARGE
  localparam cht_cfg_t CFG = CHT_LARGE;
  localparam string BUILD = "large";
`else
  localparam cht_cfg_t CFG = CHT_SMALL;
  localparam string BUILD = "small";
`endif

  cht_tb_if tbi0 ();
  cht_tb_if tbi1 ();
  cht_tb_if tbi2 ();

  // One core clock for all three bridges, and one APB clock
  initial begin
    tbi0.clk = 1'b0;
    tbi1.clk = 1'b0;
    tbi2.clk = 1'b0;
    forever begin
      #(cht_tb_env::CLK_LOW_PS);
      tbi0.clk = 1'b1;
      tbi1.clk = 1'b1;
      tbi2.clk = 1'b1;
      #(cht_tb_env::CLK_HIGH_PS);
      tbi0.clk = 1'b0;
      tbi1.clk = 1'b0;
      tbi2.clk = 1'b0;
    end
  end

  initial begin
    tbi0.pclk = 1'b0;
    tbi1.pclk = 1'b0;
    tbi2.pclk = 1'b0;
    #(cht_tb_env::PCLK_HALF_PS / 3);
    forever begin
      #(cht_tb_env::PCLK_HALF_PS);
      tbi0.pclk = ~tbi0.pclk;
      tbi1.pclk = ~tbi1.pclk;
      tbi2.pclk = ~tbi2.pclk;
    end
  end

  always @(posedge tbi0.clk) begin
    tbi0.sync_time_valid <= 1'b0;
    tbi1.sync_time_valid <= 1'b0;
    tbi2.sync_time_valid <= 1'b0;
  end

  // ===========================================================================
  // Bridges
  // ===========================================================================

  tb_three_hop_dut #(.CFG(CFG)) u_hop0 (.tbi(tbi0));
  tb_three_hop_dut #(.CFG(CFG)) u_hop1 (.tbi(tbi1));
  tb_three_hop_dut #(.CFG(CFG)) u_hop2 (.tbi(tbi2));

  // ===========================================================================
  // Frame library
  // ===========================================================================

  localparam int LIB_WORDS = 8 * 1024;
  localparam int LIB_BYTES = 256 * 1024;

  logic [31:0] lib_index_words[LIB_WORDS];
  logic [7:0] lib_data[LIB_BYTES];

  function automatic string load_library(cht_tb_frame_lib lib);
    int frames;
    int total;
    for (int i = 0; i < 8; i++) lib_index_words[i] = '0;
    $readmemh("dv/tests/cases/frames_index.hex", lib_index_words);
    $readmemh("dv/tests/cases/frames.hex", lib_data);
    if (lib_index_words[0] !== cht_tb_frame_lib::MAGIC)
      return "frame library missing or not generated by gen_frames.py";
    frames            = int'(lib_index_words[1]);
    total             = int'(lib_index_words[3]);
    lib.tag_ethertype = lib_index_words[2];
    lib.bytes         = new[total];
    for (int i = 0; i < total; i++) begin
      if ($isunknown(lib_data[i])) return "frame data ends early";
      lib.bytes[i] = lib_data[i];
    end
    for (int f = 0; f < frames; f++) begin
      int base = 8 * (f + 1);
      if ($isunknown(lib_index_words[base+4])) return "frame index ends early";
      lib.add(lib_index_words[base], lib_index_words[base+1], lib_index_words[base+2],
              lib_index_words[base+3][0], lib_index_words[base+4]);
    end
    return "";
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================

  cht_tb_three_hop chain;

  always @(posedge tbi0.clk)
    if (chain != null) begin
      chain.on_clock();
      `CHT_TB_APPLY_DRIVES(tbi0, chain.hop[0])
      `CHT_TB_APPLY_DRIVES(tbi1, chain.hop[1])
      `CHT_TB_APPLY_DRIVES(tbi2, chain.hop[2])
    end

  task automatic idle_drives(virtual cht_tb_if vif);
    vif.rst_n             = 1'b1;
    vif.presetn           = 1'b1;
    vif.psel              = 1'b0;
    vif.penable           = 1'b0;
    vif.pwrite            = 1'b0;
    vif.paddr             = '0;
    vif.pwdata            = '0;
    vif.pstrb             = '0;
    vif.pprot             = '0;
    vif.desc_valid        = 1'b0;
    vif.desc              = '0;
    vif.rdreq_ready       = 1'b0;
    vif.discard_ready     = 1'b0;
    vif.s_axis_tvalid     = '0;
    vif.s_axis_tdata      = '0;
    vif.s_axis_tkeep      = '0;
    vif.s_axis_tlast      = '0;
    vif.s_axis_tuser      = '0;
    vif.m_axis_tready     = '0;
    vif.s_axis_pre_tvalid = '0;
    vif.s_axis_pre_tdata  = '0;
    vif.s_axis_pre_tkeep  = '0;
    vif.s_axis_pre_tlast  = '0;
    vif.s_axis_pre_tuser  = '0;
    vif.m_axis_pre_tready = '0;
    vif.sync_time         = '0;
  endtask

  initial begin
    cht_tb_frame_lib lib;
    string           test_name;
    string           problem;
    int unsigned     seed;

    idle_drives(tbi0);
    idle_drives(tbi1);
    idle_drives(tbi2);
    if (!$value$plusargs("test=%s", test_name)) test_name = "three_hop";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    #1;
    tbi0.rst_n   = 1'b0;
    tbi0.presetn = 1'b0;
    tbi1.rst_n   = 1'b0;
    tbi1.presetn = 1'b0;
    tbi2.rst_n   = 1'b0;
    tbi2.presetn = 1'b0;

    lib          = new();
    problem      = load_library(lib);
    if (problem != "") begin
      $display("TEST FAILED %s: %s", test_name, problem);
      $fatal(1, "TEST FAILED");
    end

    chain = new(tbi0, tbi1, tbi2, CFG, BUILD, test_name, seed, lib);
    $display("test %s, %s build, seed %0d", test_name, BUILD, seed);
    chain.run();
    $display("TEST PASSED checks=%0d", chain.checks());
    $finish;
  end

endmodule
