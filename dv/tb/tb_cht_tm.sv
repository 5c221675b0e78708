// =============================================================================
// tb_cht_tm.sv : top-level testbench harness of Chamois-TM
// =============================================================================

// Gate-level replay swaps the device and the test class
`ifndef CHT_TB_DUT
`define CHT_TB_DUT cht_tm
`endif
`ifndef CHT_TB_CLASS
`define CHT_TB_CLASS cht_tb_tests_preempt
`endif

module tb_cht_tm;
  import cht_pkg::*;

  // ===========================================================================
  // Build and clocks
  // ===========================================================================

`ifdef CHT_BUILD_SMALL
  localparam cht_cfg_t CFG = CHT_SMALL;
  localparam string BUILD = "small";
`elsif CHT_BUILD_LARGE
  localparam cht_cfg_t CFG = CHT_LARGE;
  localparam string BUILD = "large";
`else
  localparam cht_cfg_t CFG = CHT_LARGE;
  localparam string BUILD = "none";
`endif

  localparam int P = CFG.ports;
  localparam int NUM_TQ = tx_queues(CFG);

  cht_tb_if tbi ();

  initial begin
    tbi.clk = 1'b0;
    forever begin
      #(cht_tb_env::CLK_LOW_PS) tbi.clk = 1'b1;
      #(cht_tb_env::CLK_HIGH_PS) tbi.clk = 1'b0;
    end
  end

  // pclk starts a third of a half period late, so its edges never meet clk's
  initial begin
    tbi.pclk = 1'b0;
    #(cht_tb_env::PCLK_HALF_PS / 3);
    forever #(cht_tb_env::PCLK_HALF_PS) tbi.pclk = ~tbi.pclk;
  end

  // Synchronized time in nanoseconds, from an arbitrary epoch
  longint unsigned sync_ps;
  longint          sync_offset = 0;
  int unsigned     sync_steps_made = 0;
  int unsigned     sync_invalid_left = 0;

  always @(posedge tbi.clk) begin
    sync_ps += cht_tb_env::CLK_PS;
    if (tbi.sync_step_requests != sync_steps_made) begin
      sync_steps_made   = tbi.sync_step_requests;
      sync_offset       += tbi.sync_step_ns;
      sync_invalid_left = tbi.sync_step_invalid;
    end
    tbi.sync_time       <= 64'h0000_1000_0000_0000 + sync_ps / 1000 + sync_offset;
    tbi.sync_time_valid <= sync_invalid_left == 0;
    tbi.sync_shift      <= sync_offset;
    if (sync_invalid_left != 0) sync_invalid_left--;
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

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

  `CHT_TB_DUT #(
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

  // Probes of top-level nets named in cht_tm
  assign tbi.init_done       = u_dut.init_done;
  assign tbi.release_valid   = u_dut.release_valid;
  assign tbi.release_ready   = u_dut.release_ready;
  assign tbi.release_entry   = u_dut.release_entry;
  assign tbi.dequeue_valid   = u_dut.dequeue_valid;
  assign tbi.dequeue_ready   = u_dut.dequeue_ready;
  assign tbi.dequeue         = u_dut.dequeue;
  assign tbi.tq_nonempty     = (MAX_PORTS * NUM_TC)'(u_dut.tq_nonempty);
  assign tbi.enq_valid       = u_dut.filter_enq_valid;
  assign tbi.enq_ready       = u_dut.filter_enq_ready;

  // Head checks between the calendar and the meter engine
  assign tbi.check_req_valid = u_dut.check_req_valid;
  assign tbi.check_req_ready = u_dut.check_req_ready;
  assign tbi.check_req       = u_dut.check_req;
  assign tbi.check_rsp_valid = u_dut.check_rsp_valid;
  assign tbi.check_rsp       = u_dut.check_rsp;

  // ===========================================================================
  // Frame library
  // ===========================================================================

  localparam int LIB_WORDS = 8 * 1024;
  localparam int LIB_BYTES = 256 * 1024;

  logic [31:0] lib_index_words[LIB_WORDS];
  logic [7:0] lib_data[LIB_BYTES];

  function automatic string load_library(cht_tb_frame_lib lib);
    string index_file;
    string data_file;
    int    frames;
    int    total;
    if (!$value$plusargs("frame_index=%s", index_file))
      index_file = "dv/tests/cases/frames_index.hex";
    if (!$value$plusargs("frame_data=%s", data_file)) data_file = "dv/tests/cases/frames.hex";
    for (int i = 0; i < 8; i++) lib_index_words[i] = '0;
    $readmemh(index_file, lib_index_words);
    $readmemh(data_file, lib_data);
    if (lib_index_words[0] !== cht_tb_frame_lib::MAGIC)
      return $sformatf("frame library %s missing or not generated by gen_frames.py", index_file);
    frames            = int'(lib_index_words[1]);
    total             = int'(lib_index_words[3]);
    lib.tag_ethertype = lib_index_words[2];
    lib.bytes         = new[total];
    for (int i = 0; i < total; i++) begin
      if ($isunknown(lib_data[i])) return $sformatf("frame data %s ends early", data_file);
      lib.bytes[i] = lib_data[i];
    end
    for (int f = 0; f < frames; f++) begin
      int base = 8 * (f + 1);
      if ($isunknown(lib_index_words[base+4])) return "frame index ends early";
      lib.add(lib_index_words[base], lib_index_words[base+1], lib_index_words[base+2],
              lib_index_words[base+3][0], lib_index_words[base+4]);
    end
    $display("frame library: %0d frames, %0d bytes, tag EtherType 0x%04h", frames, total,
             lib.tag_ethertype);
    return "";
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================

  `CHT_TB_CLASS env;

  always @(posedge tbi.clk)
    if (env != null) begin
      env.on_clock();
      `CHT_TB_APPLY_DRIVES(tbi, env)
    end

  initial begin
    cht_tb_frame_lib lib;
    string           test_name;
    string           problem;
    int unsigned     seed;

    // Both resets fall before the first clock edge, so every asynchronously
    // reset flop is cleared from its random initial value
    tbi.rst_n             = 1'b1;
    tbi.presetn           = 1'b1;
    tbi.psel              = 1'b0;
    tbi.penable           = 1'b0;
    tbi.pwrite            = 1'b0;
    tbi.paddr             = '0;
    tbi.pwdata            = '0;
    tbi.pstrb             = '0;
    tbi.pprot             = '0;
    tbi.desc_valid        = 1'b0;
    tbi.desc              = '0;
    tbi.rdreq_ready       = 1'b0;
    tbi.discard_ready     = 1'b0;
    tbi.s_axis_tvalid     = '0;
    tbi.s_axis_tdata      = '0;
    tbi.s_axis_tkeep      = '0;
    tbi.s_axis_tlast      = '0;
    tbi.s_axis_tuser      = '0;
    tbi.m_axis_tready     = '0;
    tbi.s_axis_pre_tvalid = '0;
    tbi.s_axis_pre_tdata  = '0;
    tbi.s_axis_pre_tkeep  = '0;
    tbi.s_axis_pre_tlast  = '0;
    tbi.s_axis_pre_tuser  = '0;
    tbi.m_axis_pre_tready = '0;
    tbi.sync_time         = '0;
    tbi.sync_time_valid   = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (BUILD == "none") begin
      $display("TEST FAILED %s: neither CHT_BUILD_LARGE nor CHT_BUILD_SMALL is defined", test_name);
      $fatal(1, "TEST FAILED");
    end
    void'($urandom(seed));
    #1;
    tbi.rst_n   = 1'b0;
    tbi.presetn = 1'b0;

    lib         = new();
    problem     = load_library(lib);
    if (problem != "") begin
      $display("TEST FAILED %s: %s", test_name, problem);
      $fatal(1, "TEST FAILED");
    end

    env = new(tbi, CFG, BUILD, test_name, seed, lib);
    if (!$value$plusargs("watchdog=%d", env.watchdog_cycles)) env.watchdog_cycles = 3_000_000;
    $display("test %s, %s build, seed %0d", test_name, BUILD, seed);
    env.run_test();
    env.priority_final();
    env.channel_final();
    env.sb.final_check();
    $display("TEST PASSED checks=%0d", env.tb_checks + env.sb.checks());
    $finish;
  end

endmodule
