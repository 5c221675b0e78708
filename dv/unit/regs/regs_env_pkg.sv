// =============================================================================
// regs_env_pkg.sv : register file testbench environment and tests
// =============================================================================

`timescale 1ps / 1ps

package regs_env_pkg;

  import cht_pkg::*;
  import regs_model_pkg::*;

  localparam cht_cfg_t CFG = CHT_BUILD;

  localparam int CLK_HALF_PS = 1042;
  localparam int TRANSFER_WATCHDOG = 20000;
  localparam int TABLE_BOUND = 512;

  typedef enum int {
    OP_WRITE,
    OP_READ,
    OP_TABLE,
    OP_WINDOW_WAIT,
    OP_CAPTURE
  } op_e;

  class regs_env;
    virtual regs_tb_if vif;
    regs_model         model;
    int unsigned       checks;
    int unsigned       pclk_half_ps;
    bit                op_busy;

    function new(virtual regs_tb_if vif, int unsigned pclk_half_ps);
      this.vif          = vif;
      this.pclk_half_ps = pclk_half_ps;
      model             = new(CFG);
      checks            = 0;
      apb_idle();
    endfunction

    function automatic void check(bit condition, string message);
      checks++;
      if (!condition) begin
        $display("TEST FAILED at %0t: %s", $realtime, message);
        $fatal(1, "check failed");
      end
    endfunction

    // ===========================================================================
    // Core environment: status, events, init_done and commands
    // ===========================================================================

    bit                 events_on;
    bit                 fcs_every_cycle;
    int                 both_channels_port;
    bit                 one_event_pending;
    int                 one_event_port;
    int                 one_event_kind;
    bit          [31:0] now_count;
    realtime            init_rise_time;
    int unsigned        time_load_pulses;
    int unsigned        capture_pulses;
    int unsigned        swap_pulses;
    bit          [31:0] last_time_value;

    task automatic run_core_environment();
      forever begin
        @(negedge vif.clk);
        now_count  = now_count + 1;
        vif.status.now = now_count;

        vif.status.drop_event   = 1'b0;
        vif.status.drop_reason  = DROP_NONE;
        vif.status.fcs_error    = '0;
        vif.status.read_error   = '0;
        vif.status.length_error = '0;

        if (vif.rst_n && events_on) begin
          if ($urandom_range(3) == 0) begin
            int reason;
            reason                 = $urandom_range(15);
            vif.status.drop_event  = 1'b1;
            vif.status.drop_reason = drop_reason_e'(reason);
            if (reason < DROP_REASONS) begin
              model.count(drop_count_addr(reason));
              if (model.get(A_IRQ_DROP_SELECT) [reason]) model.irq_event(IRQ_DROP);
            end
          end
          // Each editor of a port raises its own events
          for (int port = 0; port < int'(CFG.ports); port++) begin
            int fcs_events;
            int read_events;
            int length_events;
            fcs_events    = 0;
            read_events   = 0;
            length_events = 0;
            for (int channel = 0; channel < CHANNELS; channel++) begin
              if ($urandom_range(15) == 0) begin
                vif.status.fcs_error[channel][port] = 1'b1;
                fcs_events++;
              end
              if ($urandom_range(15) == 0) begin
                vif.status.read_error[channel][port] = 1'b1;
                read_events++;
              end
              if ($urandom_range(15) == 0) begin
                vif.status.length_error[channel][port] = 1'b1;
                length_events++;
              end
            end
            count_port_events(port, fcs_events, read_events, length_events);
          end
        end

        // One flag raised in every cycle
        if (vif.rst_n && fcs_every_cycle) begin
          vif.status.fcs_error[0][0] = 1'b1;
          model.count(port_count_addr(0, 0));
          model.irq_event(IRQ_FCS_ERROR);
        end

        // Every error of both channels of one port in every cycle
        if (vif.rst_n && both_channels_port >= 0) begin
          for (int channel = 0; channel < CHANNELS; channel++) begin
            vif.status.fcs_error[channel][both_channels_port]    = 1'b1;
            vif.status.read_error[channel][both_channels_port]   = 1'b1;
            vif.status.length_error[channel][both_channels_port] = 1'b1;
          end
          count_port_events(both_channels_port, CHANNELS, CHANNELS, CHANNELS);
        end

        // One event of the preemptable channel for one cycle
        if (vif.rst_n && one_event_pending) begin
          unique case (one_event_kind)
            0:       vif.status.fcs_error[1][one_event_port] = 1'b1;
            1:       vif.status.read_error[1][one_event_port] = 1'b1;
            default: vif.status.length_error[1][one_event_port] = 1'b1;
          endcase
          count_port_events(one_event_port, int'(one_event_kind == 0), int'(one_event_kind == 1),
                            int'(one_event_kind == 2));
          one_event_pending = 1'b0;
        end

        // Commands from the register file
        if (vif.rst_n) begin
          if (vif.ctl.time_load) begin
            time_load_pulses++;
            last_time_value = vif.ctl.time_value;
          end
          if (vif.ctl.swap) swap_pulses++;
          if (vif.ctl.capture) begin
            capture_pulses++;
            vif.status.capture_local      = now_count;
            vif.status.capture_sync       = {$urandom, $urandom};
            vif.status.capture_sync_valid = 1'($urandom);
            model.capture_local           = vif.status.capture_local;
            model.capture_sync            = vif.status.capture_sync;
            model.capture_sync_valid      = vif.status.capture_sync_valid;
          end
        end
      end
    endtask

    function automatic void count_port_events(int port, int fcs_events, int read_events,
                                              int length_events);
      if (fcs_events != 0) begin
        model.count(port_count_addr(port, 0), fcs_events);
        model.irq_event(IRQ_FCS_ERROR);
      end
      if (read_events != 0) begin
        model.count(port_count_addr(port, 1), read_events);
        model.irq_event(IRQ_READ_ERROR);
      end
      if (length_events != 0) begin
        model.count(port_count_addr(port, 2), length_events);
        model.irq_event(IRQ_LENGTH_ERROR);
      end
    endfunction

    // Commands are one-cycle pulses
    logic [2:0] ctl_previous;

    task automatic run_command_monitor();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n) begin
          if (ctl_previous[0]) check(!vif.ctl.time_load, "time_load longer than one cycle");
          if (ctl_previous[1]) check(!vif.ctl.capture, "capture longer than one cycle");
          if (ctl_previous[2]) check(!vif.ctl.swap, "swap longer than one cycle");
        end
        ctl_previous = vif.rst_n ? {vif.ctl.swap, vif.ctl.capture, vif.ctl.time_load} : 3'b000;
      end
    endtask

    // init_done rises a random time after each core reset
    int unsigned init_delay;

    task automatic core_init_sequence();
      vif.status.init_done = 1'b0;
      model.init_done = 1'b0;
      init_rise_time = 0;
      @(posedge vif.rst_n);
      repeat (init_delay) @(negedge vif.clk);
      if (vif.rst_n) begin
        vif.status.init_done = 1'b1;
        model.init_done = 1'b1;
        init_rise_time = $realtime;
      end
    endtask

    // ===========================================================================
    // Table responder
    // ===========================================================================

    // Fields other than the write bit are taken from the model when the
    // request appears, because earlier window writes and swaps land first.
    typedef struct {
      bit write;
      bit optional;
    } table_expect_t;

    table_expect_t                  table_expected   [$];
    bit            [TBL_DATA_W-1:0] table_memory[bit      [20:0]];
    int unsigned                    table_delay_max;
    int unsigned                    table_ops;
    int unsigned                    responder_count;
    bit                             responder_active;
    realtime                        last_done_time;

    function automatic bit [TBL_DATA_W-1:0] table_entry(bit [3:0] table_id, bit bank,
                                                        bit [15:0] index);
      bit [20:0] key;
      key = {table_id, bank, index};
      if (!table_memory.exists(key)) begin
        table_memory[key] = {$urandom, $urandom, $urandom, $urandom};
      end
      return table_memory[key];
    endfunction

    task automatic run_responder();
      forever begin
        @(negedge vif.clk or negedge vif.rst_n);
        if (!vif.rst_n) begin
          vif.tbl_rsp.done  = 1'b0;
          vif.tbl_rsp.rdata = '0;
          responder_active  = 1'b0;
          table_expected.delete();
        end else begin
          vif.tbl_rsp.done  = 1'b0;
          vif.tbl_rsp.rdata = {$urandom, $urandom, $urandom, $urandom};

          if (responder_active) begin
            check(vif.tbl_req.valid, "table request dropped before done");
            if (responder_count == 0) begin
              bit [20:0] key;
              key              = {4'(vif.tbl_req.table_id), vif.tbl_req.bank, vif.tbl_req.index};
              vif.tbl_rsp.done = 1'b1;
              if (vif.tbl_req.write) begin
                table_memory[key] = vif.tbl_req.wdata;
              end else begin
                vif.tbl_rsp.rdata =
                    table_entry(4'(vif.tbl_req.table_id), vif.tbl_req.bank, vif.tbl_req.index);
                for (int k = 0; k < 4; k++) begin
                  model.value[A_TBL_DATA+4*k] = vif.tbl_rsp.rdata[32*k+:32];
                end
              end
              model.irq_event(IRQ_TABLE_DONE);
              model.table_busy = 1'b0;
              responder_active = 1'b0;
              last_done_time   = $realtime;
              table_ops++;
            end else begin
              responder_count--;
            end
          end else if (vif.tbl_req.valid) begin
            table_expect_t                  expected;
            bit            [TBL_DATA_W-1:0] wdata;
            check(table_expected.size() > 0, "table request without a command");
            expected = table_expected.pop_front();
            for (int k = 0; k < 4; k++) wdata[32*k+:32] = model.value[A_TBL_DATA+4*k];
            check(vif.tbl_req.write == expected.write, "table request write bit");
            check(32'(vif.tbl_req.table_id) == model.value[A_TBL_SELECT],
                  "table request table number");
            check(vif.tbl_req.bank == !model.active_bank, "table request bank");
            check(32'(vif.tbl_req.index) == model.value[A_TBL_INDEX], "table request index");
            if (expected.write) check(vif.tbl_req.wdata == wdata, "table request data");
            model.table_busy = 1'b1;
            responder_active = 1'b1;
            responder_count  = $urandom_range(table_delay_max);
          end
        end
      end
    endtask

    // ===========================================================================
    // APB master
    // ===========================================================================

    typedef struct {
      bit [31:0] rdata;
      bit        err;
      bit        aborted;
      realtime   start_time;
      realtime   end_time;
    } result_t;

    function automatic void apb_idle();
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.pprot   = '0;
    endfunction

    // The setup phase is driven at once, the access phase at the next negedge
    // after the setup phase was sampled.
    task automatic apb(input bit write, input int addr, input bit [31:0] wdata,
                       input bit [3:0] strb, output result_t result);
      int waits;

      result      = '{default: 0};
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = write;
      vif.paddr   = 16'(addr);
      vif.pwdata  = wdata;
      vif.pstrb   = strb;
      vif.pprot   = 3'($urandom);
      @(posedge vif.pclk);
      @(negedge vif.pclk);
      vif.penable       = 1'b1;
      result.start_time = $realtime + pclk_half_ps;

      waits             = 0;
      forever begin
        @(negedge vif.pclk);
        if (!vif.presetn) begin
          result.aborted = 1'b1;
          break;
        end
        if (vif.pready) begin
          result.rdata = vif.prdata;
          result.err   = vif.pslverr;
          @(posedge vif.pclk);
          result.end_time = $realtime;
          @(negedge vif.pclk);
          break;
        end
        waits++;
        if (waits > TRANSFER_WATCHDOG) begin
          $display("TEST FAILED transfer watchdog, address %h", addr);
          $fatal(1, "watchdog");
        end
      end
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
    endtask

    task automatic apb_start_at_negedge();
      @(negedge vif.pclk);
    endtask

    function automatic realtime latency_bound();
      return 6.0 * 2 * pclk_half_ps + 12.0 * 2 * CLK_HALF_PS;
    endfunction

    // ===========================================================================
    // Checked accesses against the model
    // ===========================================================================

    function automatic void check_csr();
      check(vif.csr.intake_enable == model.value[A_CONTROL][0], "csr.intake_enable");
      check(vif.csr.prescale == model.value[A_PRESCALE][15:0], "csr.prescale");
      check(vif.csr.tag_ethertype == model.value[A_TAG_ETHERTYPE][15:0], "csr.tag_ethertype");
      check(32'(vif.csr.max_frame) == model.value[A_MAX_FRAME], "csr.max_frame");
      check(vif.csr.active_bank == model.active_bank, "csr.active_bank");
      for (int p = 0; p < int'(CFG.ports); p++) begin
        check(32'(vif.csr.port[p].edit_mode) == model.value[port_cfg_addr(p, 0)], "edit_mode");
        check(32'(vif.csr.port[p].pcp_tc_map) == model.value[port_cfg_addr(p, 1)], "pcp_tc_map");
        check(32'(vif.csr.port[p].lc_tc_map) == model.value[port_cfg_addr(p, 2)], "lc_tc_map");
        check(32'(vif.csr.port[p].tc_shaped) == model.value[port_cfg_addr(p, 3)], "tc_shaped");
        check(32'(vif.csr.port[p].byte_limit) == model.value[port_cfg_addr(p, 4)], "byte_limit");
        check(32'(vif.csr.port[p].ticks_per_byte) == model.value[port_cfg_addr(p, 5)],
              "ticks_per_byte");
        check(32'(vif.csr.port[p].holdover) == model.value[port_cfg_addr(p, 6)], "holdover");
      end
      for (int b = 0; b < 2; b++) begin
        for (int c = 0; c < 8; c++) begin
          check(32'(vif.csr.buffer[b].class_min[c]) == model.bank_value[b][A_CLASS_MIN+4*c],
                $sformatf("class_min bank %0d class %0d", b, c));
        end
        for (int p = 0; p < int'(CFG.ports); p++) begin
          check(32'(vif.csr.buffer[b].port_min[p]) == model.bank_value[b][A_PORT_MIN+4*p],
                $sformatf("port_min bank %0d port %0d", b, p));
        end
        check(32'(vif.csr.buffer[b].alpha) == model.bank_value[b][A_ALPHA], "alpha");
        check(32'(vif.csr.buffer[b].marked_alpha) == model.bank_value[b][A_MARKED_ALPHA],
              "marked_alpha");
      end
    endfunction

    task automatic write_reg(int addr, bit [31:0] data, bit [3:0] strb = 4'hF, bit expect_wait = 0);
      result_t           result;
      bit                expected_err;
      bit          [2:0] commands;
      int unsigned       time_loads;
      int unsigned       captures;
      int unsigned       swaps;

      expected_err = model.write_error(addr, data, strb);
      expect_wait  = expect_wait || (model.table_busy && is_window(addr));
      time_loads   = time_load_pulses;
      captures     = capture_pulses;
      swaps        = swap_pulses;

      // The table request can be answered before the transfer ends
      if (!expected_err && addr == A_TBL_COMMAND) begin
        table_expected.push_back('{write: data[0], optional: 1'b0});
        model.table_busy = 1'b1;
      end

      apb(1'b1, addr, data, strb, result);
      check(!result.aborted, "write aborted without APB reset");
      check(result.err == expected_err, $sformatf(
            "write %h data %h strb %h: pslverr %0d, expected %0d",
            addr,
            data,
            strb,
            result.err,
            expected_err
            ));
      if (!expect_wait) begin
        check(result.end_time - result.start_time <= latency_bound(), $sformatf(
              "write %h took %0t", addr, result.end_time - result.start_time));
      end

      if (!expected_err) begin
        commands = model.write(addr, data);
      end else begin
        commands = '0;
      end
      check(time_load_pulses - time_loads == 32'(commands[0]), "time_load pulses");
      check(capture_pulses - captures == 32'(commands[1]), "capture pulses");
      check(swap_pulses - swaps == 32'(commands[2]), "swap pulses");
      if (commands[0]) begin
        check(last_time_value == model.value[A_TIME_LOAD_VALUE], "time_value at load");
      end
      check_csr();
    endtask

    task automatic read_reg(int addr, bit expect_wait = 0);
      result_t        result;
      bit             expected_err;
      bit      [31:0] now_before;
      bit             busy_before;

      expected_err = model.read_error(addr);
      expect_wait  = expect_wait || (model.table_busy && is_window(addr));
      now_before   = now_count;
      busy_before  = model.table_busy;

      apb(1'b0, addr, 32'($urandom), 4'($urandom), result);
      check(!result.aborted, "read aborted without APB reset");
      check(result.err == expected_err, $sformatf(
            "read %h: pslverr %0d, expected %0d", addr, result.err, expected_err));
      if (!expect_wait) begin
        check(result.end_time - result.start_time <= latency_bound(), $sformatf(
              "read %h took %0t", addr, result.end_time - result.start_time));
      end

      if (expected_err) begin
        check(result.rdata == 0, "read with error returned data");
      end else if (addr == A_NOW) begin
        check(result.rdata - now_before <= now_count - now_before, $sformatf(
              "NOW %h outside %h to %h", result.rdata, now_before, now_count));
      end else if (addr == A_TBL_STATUS) begin
        if (busy_before == model.table_busy) begin
          check(result.rdata == 32'(busy_before), "TBL_STATUS busy");
        end else begin
          check(result.rdata <= 1, "TBL_STATUS reserved bits");
        end
      end else if (model.access[addr] == ACC_LIVE) begin
        check(result.rdata == model.read_live(addr), $sformatf(
              "read %h: %h, expected %h", addr, result.rdata, model.read_live(addr)));
      end else begin
        check(result.rdata == model.read(addr), $sformatf(
              "read %h: %h, expected %h", addr, result.rdata, model.read(addr)));
      end
    endtask

    function automatic bit is_window(int addr);
      return (addr & ~3) inside {A_TBL_SELECT, A_TBL_INDEX, A_TBL_DATA, A_TBL_DATA + 4,
                                 A_TBL_DATA + 8, A_TBL_DATA + 12, A_TBL_COMMAND};
    endfunction

    task automatic wait_quiet();
      repeat (8) @(negedge vif.clk);
    endtask

    task automatic check_irq();
      wait_quiet();
      check(vif.irq == model.irq_expected(), $sformatf(
            "irq %0d, expected %0d", vif.irq, model.irq_expected()));
    endtask

    task automatic read_all();
      foreach (model.access[addr]) read_reg(addr);
    endtask

    function automatic int random_mapped();
      int addresses[$];
      foreach (model.access[addr]) addresses.push_back(addr);
      return addresses[$urandom_range(addresses.size()-1)];
    endfunction

    function automatic bit [31:0] random_data(int addr);
      unique case ($urandom_range(
          7
      ))
        0:       return 0;
        1:       return 32'hFFFF_FFFF;
        2:       return (addr == A_TBL_SELECT) ? 0 : 3;
        default: return $urandom;
      endcase
    endfunction

    // Waits until the table responder and every queued command are finished
    task automatic wait_table_idle();
      int waited;
      waited = 0;
      while (vif.tbl_req.valid || responder_active || table_expected.size() != 0) begin
        @(negedge vif.clk);
        waited++;
        check(waited < 4 * TABLE_BOUND, "table operation never finished");
      end
    endtask

    // ===========================================================================
    // Resets
    // ===========================================================================

    task automatic core_reset_pulse(int unsigned low_ps);
      vif.rst_n = 1'b0;
      model.reset();
      fork
        core_init_sequence();
      join_none
      #(low_ps);
      while (op_busy) @(negedge vif.clk);
      vif.rst_n = 1'b1;
    endtask

    task automatic wait_init();
      int waited;
      waited = 0;
      while (!vif.status.init_done) begin
        @(negedge vif.clk);
        waited++;
        check(waited < 100000, "init_done never rose");
      end
      repeat (4) @(negedge vif.pclk);
      apb_start_at_negedge();
    endtask

    // Shortest legal reset pulses, with some random extra length
    function automatic int unsigned presetn_low_ps();
      return 4 * 2 * CLK_HALF_PS +
          (($urandom_range(1) == 0) ? 0 : $urandom_range(6 * 2 * CLK_HALF_PS));
    endfunction

    function automatic int unsigned rst_n_low_ps();
      return 4 * 2 * pclk_half_ps +
          (($urandom_range(1) == 0) ? 0 : $urandom_range(6 * 2 * pclk_half_ps));
    endfunction

    // ===========================================================================
    // Tests
    // ===========================================================================

    task automatic test_reset_values();
      read_all();
      check_csr();
      check(vif.ctl.time_load == 0 && vif.ctl.capture == 0 && vif.ctl.swap == 0,
            "ctl idle after reset");
      check(!vif.tbl_req.valid, "no table request after reset");
      check_irq();
    endtask

    task automatic test_read_write(int operations);
      for (int i = 0; i < operations; i++) begin
        int addr;
        addr = random_mapped();
        if (model.access[addr] == ACC_LIVE || $urandom_range(2) == 0) begin
          read_reg(addr);
        end else begin
          if (addr == A_COMMAND && $urandom_range(1) == 0) begin
            model.free_count             = 15'(CFG.descriptors);
            vif.status.free_count        = model.free_count;
            model.descriptor_inside      = 1'b0;
            vif.status.descriptor_inside = model.descriptor_inside;
          end
          write_reg(addr, random_data(addr), ($urandom_range(9) == 0) ? 4'($urandom) : 4'hF);
          if ($urandom_range(1) == 0) read_reg(addr);
        end
        if ($urandom_range(15) == 0) begin
          wait_table_idle();
          model.free_count = 15'($urandom_range(CFG.descriptors));
          vif.status.free_count = model.free_count;
          model.descriptor_inside = ($urandom_range(3) == 0);
          vif.status.descriptor_inside = model.descriptor_inside;
          set_hold_request(16'($urandom));
        end
      end
      wait_table_idle();
      read_all();
      check_irq();
    endtask

    task automatic test_errors();
      // Address sweep of every region
      for (int addr = 'h0000; addr < 'h0400; addr += 4) read_reg(addr);
      for (int addr = 'h1000; addr < 'h1200; addr += 4) read_reg(addr);
      for (int addr = 'h2000; addr < 'h2100; addr += 4) read_reg(addr);
      for (int i = 0; i < 200; i++) begin
        int addr;
        addr = $urandom_range(16'hFFFF);
        if ($urandom_range(1) == 0) read_reg(addr);
        else write_reg(addr & ~3, $urandom);
      end

      // Misaligned, partial and read-only writes
      for (int i = 0; i < 40; i++) begin
        int addr;
        addr = random_mapped() | $urandom_range(1, 3);
        read_reg(addr);
        write_reg(addr, $urandom);
      end
      for (int i = 0; i < 40; i++) begin
        int addr;
        addr = random_mapped();
        write_reg(addr, $urandom, 4'($urandom_range(14)));
        read_reg(addr);
      end
      foreach (model.access[addr]) begin
        if (model.access[addr] inside {ACC_RO, ACC_LIVE}) begin
          write_reg(addr, $urandom);
          read_reg(addr);
        end
      end

      // Values that are not allowed
      write_reg(A_PRESCALE, 32'h1234_0000);
      read_reg(A_PRESCALE);
      for (int p = 0; p < int'(CFG.ports); p++) begin
        write_reg(port_cfg_addr(p, 0), 32'h0000_0003);
        read_reg(port_cfg_addr(p, 0));
      end
      for (int t = 0; t < 16; t++) begin
        write_reg(A_TBL_SELECT, t);
        read_reg(A_TBL_SELECT);
      end

      // Time load only while idle
      model.free_count = 15'(CFG.descriptors);
      vif.status.free_count = model.free_count;
      write_reg(A_TIME_LOAD_VALUE, 32'hFFFF_FF00);
      write_reg(A_CONTROL, 1);
      write_reg(A_COMMAND, 32'h1);
      write_reg(A_CONTROL, 0);
      model.free_count = 15'(CFG.descriptors - 1);
      vif.status.free_count = model.free_count;
      write_reg(A_COMMAND, 32'h7);
      read_reg(A_STATUS);
      model.free_count = 15'(CFG.descriptors);
      vif.status.free_count = model.free_count;
      read_reg(A_STATUS);

      // Every entry free, but a descriptor inside
      model.descriptor_inside = 1'b1;
      vif.status.descriptor_inside = model.descriptor_inside;
      read_reg(A_STATUS);
      write_reg(A_COMMAND, 32'h1);
      model.descriptor_inside = 1'b0;
      vif.status.descriptor_inside = model.descriptor_inside;
      read_reg(A_STATUS);
      write_reg(A_COMMAND, 32'h1);
      write_reg(A_TIME_LOAD_VALUE, 32'h0000_0042);
      write_reg(A_COMMAND, 32'h3);
      write_reg(A_CONTROL, 1);
      write_reg(A_COMMAND, 32'h6);
      check_irq();
    endtask

    task automatic table_operation(bit write, bit [15:0] index, bit read_back);
      write_reg(A_TBL_INDEX, index, 4'hF, 1);
      if (write) begin
        for (int k = 0; k < 4; k++) write_reg(A_TBL_DATA + 4 * k, $urandom, 4'hF, 1);
      end
      write_reg(A_TBL_COMMAND, 32'(write), 4'hF, 1);
      if (table_delay_max > 150) begin
        read_reg(A_TBL_STATUS);
        read_reg(A_SCRATCH);
      end
      if (read_back) begin
        for (int k = 0; k < 4; k++) read_reg(A_TBL_DATA + 4 * k, 1);
        check(last_done_time <= $realtime, "window read ended before the table was done");
      end
    endtask

    task automatic test_table(int operations);
      write_reg(A_IRQ_ENABLE, 32'h3F);
      write_reg(A_TBL_SELECT, 5);
      for (int i = 0; i < operations; i++) begin
        bit [15:0] index;
        index = 16'($urandom_range(7));
        if ($urandom_range(7) == 0) write_reg(A_COMMAND, 32'h4, 4'hF, 1);
        if ($urandom_range(7) == 0) write_reg(A_TBL_SELECT, $urandom_range(15), 4'hF, 1);
        table_operation($urandom_range(1), index, $urandom_range(1));
        if ($urandom_range(3) == 0) begin
          wait_table_idle();
          check_irq();
          write_reg(A_IRQ_STATUS, 32'h3F);
          check_irq();
        end
      end
      wait_table_idle();
      read_all();
    endtask

    task automatic test_counters();
      write_reg(A_IRQ_ENABLE, 32'h3F);
      write_reg(A_IRQ_DROP_SELECT, 32'h0000_0A5A);
      for (int round = 0; round < 6; round++) begin
        events_on = 1'b1;
        for (int i = 0; i < 20; i++) begin
          if ($urandom_range(1) == 0) write_reg(A_SCRATCH, $urandom);
          else read_reg(A_SCRATCH);
        end
        events_on = 1'b0;
        wait_quiet();
        foreach (model.access[addr]) begin
          if (model.is_counter(addr)) read_reg(addr);
        end
        read_reg(A_IRQ_STATUS);
        check_irq();
        write_reg(A_IRQ_STATUS, $urandom);
        check_irq();
        write_reg(A_IRQ_ENABLE, $urandom);
        check_irq();
        write_reg(A_IRQ_DROP_SELECT, $urandom);
        // Counter loads near the wrap
        for (int i = 0; i < 8; i++) begin
          int addr;
          do addr = random_mapped(); while (!model.is_counter(addr));
          write_reg(addr, 32'hFFFF_FFFF - $urandom_range(40));
        end
      end
      events_on = 1'b1;
      repeat (200) @(negedge vif.clk);
      events_on = 1'b0;
      wait_quiet();
      foreach (model.access[addr]) begin
        if (model.is_counter(addr)) read_reg(addr);
      end
      check_irq();
    endtask

    // A counter load while events keep arriving. The load's own cycle is not
    // seen by the testbench, so the result is checked against a range.
    task automatic test_counter_load_under_events();
      for (int i = 0; i < 10; i++) begin
        result_t        result;
        bit      [31:0] base;
        bit      [31:0] count_before;
        bit      [31:0] count_after;
        int             addr;

        addr         = port_count_addr($urandom_range(CFG.ports - 1), $urandom_range(2));
        base         = 32'hFFFF_FFFF - $urandom_range(500);
        count_before = model.value[addr];
        events_on    = 1'b1;
        apb(1'b1, addr, base, 4'hF, result);
        check(!result.err, "counter load");
        count_after = model.value[addr];
        events_on   = 1'b0;
        wait_quiet();
        apb(1'b0, addr, 0, 4'hF, result);
        check(!result.err, "counter read");
        // Events counted by the model from the start of the load
        check(result.rdata - base <= model.value[addr] - count_before, $sformatf(
              "counter %h: %h after load of %h, more than %0d events",
              addr,
              result.rdata,
              base,
              model.value[addr] - count_before
              ));
        check(result.rdata - base >= model.value[addr] - count_after, $sformatf(
              "counter %h: %h after load of %h, fewer than %0d events",
              addr,
              result.rdata,
              base,
              model.value[addr] - count_after
              ));
        model.value[addr] = result.rdata;
      end
    endtask

    task automatic test_commands();
      for (int round = 0; round < 4; round++) begin
        for (int c = 0; c < 8; c++) write_reg(A_CLASS_MIN + 4 * c, $urandom);
        for (int p = 0; p < int'(CFG.ports); p++) write_reg(A_PORT_MIN + 4 * p, $urandom);
        write_reg(A_ALPHA, $urandom);
        write_reg(A_MARKED_ALPHA, $urandom);
        write_reg(A_COMMAND, 32'h4);
        read_reg(A_STATUS);
        for (int c = 0; c < 8; c++) read_reg(A_CLASS_MIN + 4 * c);
        read_reg(A_ALPHA);
        write_reg(A_COMMAND, 32'h2);
        read_reg(A_CAPTURE_LOCAL);
        read_reg(A_CAPTURE_SYNC_LOW);
        read_reg(A_CAPTURE_SYNC_HIGH);
        read_reg(A_CAPTURE_SYNC_VALID);
        read_reg(A_NOW);
      end
      write_reg(A_IRQ_ENABLE, 32'h10);
      check_irq();
      write_reg(A_IRQ_STATUS, 32'h10);
      check_irq();
    endtask

    // Random configuration so that a reset has something to clear
    task automatic scramble_config();
      for (int i = 0; i < 12; i++) begin
        int addr;
        do addr = random_mapped(); while (model.access[addr] != ACC_RW || addr == A_TBL_SELECT);
        write_reg(addr, random_data(addr));
      end
      write_reg(A_COMMAND, 32'h4);
    endtask

    int unsigned early_accesses;

    task automatic test_core_reset(int rounds);
      for (int round = 0; round < rounds; round++) begin
        op_e                op;
        int                 addr;
        bit          [31:0] data;
        result_t            result;
        result_t            first;
        int unsigned        delay_ps;
        bit          [31:0] old_value;

        scramble_config();
        write_reg(A_TBL_SELECT, 0);
        op = op_e'($urandom_range(4));
        do
        addr = random_mapped();
        while (model.access[addr] != ACC_RW || addr == A_TBL_SELECT || model.is_counter(
            addr
        ));
        data      = $urandom;
        old_value = model.get(addr);
        if (op == OP_WINDOW_WAIT) begin
          table_delay_max = 400;
          write_reg(A_TBL_COMMAND, 0, 4'hF, 1);
        end
        if (op == OP_TABLE) begin
          table_expected.push_back('{write: 1'b0, optional: 1'b1});
        end
        events_on = 1'b1;
        delay_ps  = $urandom_range(40 * 2 * CLK_HALF_PS);
        op_busy   = 1'b1;

        fork
          begin
            unique case (op)
              OP_WRITE:       apb(1'b1, addr, data, 4'hF, result);
              OP_READ:        apb(1'b0, addr, 0, 4'hF, result);
              OP_TABLE:       apb(1'b1, A_TBL_COMMAND, 0, 4'hF, result);
              OP_WINDOW_WAIT: apb(1'b0, A_TBL_DATA, 0, 4'hF, result);
              OP_CAPTURE:     apb(1'b1, A_COMMAND, 2, 4'hF, result);
              default:        ;
            endcase
            op_busy = 1'b0;
          end
          begin
            #(delay_ps);
            events_on = 1'b0;
            // The reset is held until the interrupted transfer has ended, so that
            // the first access after it starts on an idle bus
            core_reset_pulse(rst_n_low_ps());
            // First vif.pclk cycle after the reset
            apb($urandom_range(1), random_mapped(), $urandom, 4'hF, first);
            check(!first.aborted, "first access after core reset aborted");
            if (first.end_time < init_rise_time || init_rise_time == 0) begin
              check(first.err, "access right after core reset without PSLVERR");
              check(first.rdata == 0, "access right after core reset returned data");
            end
            // Further accesses while the core runs but has not raised init_done
            while (!vif.status.init_done) begin
              bit        early_write;
              int        early_addr;
              bit [31:0] early_data;

              early_write = 1'($urandom_range(1));
              do early_addr = random_mapped(); while (early_addr inside {A_COMMAND, A_TBL_COMMAND});
              early_data = $urandom;
              apb(early_write, early_addr, early_data, 4'hF, first);
              if (init_rise_time == 0 || first.end_time < init_rise_time) begin
                check(first.err && first.rdata == 0, "access before init_done without PSLVERR");
                early_accesses++;
              end else if (early_write && !first.err) begin
                // Reached the core after init_done, so it was executed
                check(!model.write_error(early_addr, early_data, 4'hF),
                      "write accepted around init_done that the map refuses");
                void'(model.write(early_addr, early_data));
              end
            end
          end
        join

        check(!result.aborted, "transfer aborted by core reset");
        if (!result.err && op == OP_READ) begin
          // A read that was answered was executed before the reset
          check(result.rdata == old_value, $sformatf(
                "read %h across core reset: %h, expected %h", addr, result.rdata, old_value));
        end
        wait_init();
        check(model.init_done, "model init");
        table_delay_max = 64;
        read_all();
        check_csr();
        check_irq();
        table_operation(1'b1, 16'(round), 1'b1);
        wait_table_idle();
      end
    endtask

    task automatic test_apb_reset(int rounds);
      for (int round = 0; round < rounds; round++) begin
        op_e                op;
        int                 addr;
        bit          [31:0] old_value;
        bit          [31:0] data;
        result_t            result;
        result_t            first;
        int unsigned        delay_ps;
        int unsigned        captures;

        op = op_e'($urandom_range(4));
        do
        addr = random_mapped();
        while (model.access[addr] != ACC_RW || addr == A_TBL_SELECT || model.is_counter(
            addr
        ));
        old_value = model.get(addr);
        do data = $urandom; while (model.write_error(addr, data, 4'hF));
        captures = capture_pulses;
        wait_table_idle();
        if (op == OP_WINDOW_WAIT) begin
          table_delay_max = 400;
          write_reg(A_TBL_COMMAND, 0, 4'hF, 1);
        end
        if (op == OP_TABLE) begin
          table_delay_max = 400;
          table_expected.push_back('{write: 1'b0, optional: 1'b1});
        end
        events_on = 1'b1;
        delay_ps  = $urandom_range(2 * pclk_half_ps, 12 * 2 * pclk_half_ps + 10 * 2 * CLK_HALF_PS);

        fork
          begin
            unique case (op)
              OP_WRITE:       apb(1'b1, addr, data, 4'hF, result);
              OP_READ:        apb(1'b0, addr, 0, 4'hF, result);
              OP_TABLE:       apb(1'b1, A_TBL_COMMAND, 0, 4'hF, result);
              OP_WINDOW_WAIT: apb(1'b0, A_TBL_DATA, 0, 4'hF, result);
              OP_CAPTURE:     apb(1'b1, A_COMMAND, 2, 4'hF, result);
              default:        ;
            endcase
          end
          begin
            #(delay_ps);
            vif.presetn = 1'b0;
            #(presetn_low_ps());
            @(posedge vif.pclk);
            #1;
            vif.presetn = 1'b1;
          end
        join

        // First vif.pclk cycle after the reset: read back what the aborted write hit
        if (op == OP_WRITE) begin
          apb(1'b0, addr, 0, 4'hF, first);
          check(!first.aborted && !first.err, $sformatf(
                "first access after APB reset, op %s, aborted %0d err %0d, write aborted %0d",
                op.name(),
                first.aborted,
                first.err,
                result.aborted
                ));
          check(first.rdata == old_value || first.rdata == (data & model.mask[addr]), $sformatf(
                "register %h after aborted write: %h, neither %h nor %h",
                addr,
                first.rdata,
                old_value,
                data & model.mask[addr]
                ));
          if (!result.aborted) begin
            check(!result.err && first.rdata == (data & model.mask[addr]),
                  "completed write before APB reset not applied");
          end
          void'(model.write(addr, first.rdata));
          if (result.aborted) begin
            $display("apb reset round %0d: write to %h aborted, register reads %h", round, addr,
                     first.rdata);
          end
        end else begin
          apb(1'b0, A_SCRATCH, 0, 4'hF, first);
          check(!first.aborted && !first.err, $sformatf(
                "first access after APB reset, op %s, aborted %0d err %0d, op aborted %0d",
                op.name(),
                first.aborted,
                first.err,
                result.aborted
                ));
          check(first.rdata == model.value[A_SCRATCH], "SCRATCH after APB reset");
        end
        if (op == OP_CAPTURE) check(capture_pulses - captures <= 1, "aborted capture repeated");
        if (op == OP_TABLE && result.aborted) begin
          wait_table_idle_optional();
        end
        wait_table_idle();
        events_on = 1'b0;
        wait_quiet();
        table_delay_max = 64;
        foreach (model.access[addr]) begin
          if (model.is_counter(addr)) read_reg(addr);
        end
        check_csr();
        read_reg(A_IRQ_STATUS);
        write_reg(A_IRQ_STATUS, 32'h3F);
      end
    endtask

    // An aborted table command may never issue its request
    task automatic wait_table_idle_optional();
      repeat (TABLE_BOUND) @(negedge vif.clk);
      if (table_expected.size() != 0 && table_expected[0].optional) begin
        void'(table_expected.pop_front());
      end else if (!responder_active && !vif.tbl_req.valid) begin
        model.table_busy = 1'b0;
      end
    endtask

    // ===========================================================================
    // Two-phase swap
    // ===========================================================================

    localparam int SWAP_STAGES = 4;
    localparam int SWAP_CLEAR_BOUND = 6;

    // One record in the tracked pipeline. A record is processed in order
    // inside its stage and then waits for its handshake on the pass or drop
    // side, each side in order.
    typedef struct {
      bit bank;
      bit drop;
      bit processed;
    } record_t;

    record_t     stage_records       [SWAP_STAGES][$];
    bit          pipeline_on;
    int unsigned pass_chance;
    int unsigned drop_chance;
    int unsigned accept_chance;
    longint      quiet_since;
    longint      new_decided_at;
    longint      cycle_count;
    int unsigned swap_checks_pending;
    int unsigned swap_checks_clear;

    // An old record can still read a banked table while it is unprocessed,
    // or processed for passing and not yet handed to the next stage
    function automatic bit old_in_use(bit old_bank);
      for (int stage = 0; stage < SWAP_STAGES; stage++) begin
        foreach (stage_records[stage][k]) begin
          if (stage_records[stage][k].bank == old_bank &&
              (!stage_records[stage][k].processed || !stage_records[stage][k].drop)) begin
            return 1;
          end
        end
      end
      return 0;
    endfunction

    function automatic bit pipeline_empty();
      for (int stage = 0; stage < SWAP_STAGES; stage++) begin
        if (stage_records[stage].size() != 0) return 0;
      end
      return 1;
    endfunction

    // Drives one cycle of pipeline events at the negedge, and checks the
    // pending output against the rules of the specification
    task automatic run_pipeline();
      forever begin
        bit      [SWAP_STAGES-1:0] pass;
        bit      [SWAP_STAGES-1:0] pass_bank;
        bit      [SWAP_STAGES-1:0] drop;
        bit                        accept;
        record_t                   moving    [SWAP_STAGES];

        @(negedge vif.clk);
        cycle_count++;
        pass = '0;
        drop = '0;
        accept = 1'b0;
        pass_bank = '0;

        if (vif.rst_n && pipeline_on) begin
          // Handshakes of processed records, last stage first
          for (int stage = SWAP_STAGES - 1; stage >= 0; stage--) begin
            int first_pass;
            int first_drop;
            first_pass = -1;
            first_drop = -1;
            foreach (stage_records[stage][k]) begin
              if (first_pass < 0 && !stage_records[stage][k].drop) first_pass = k;
              if (first_drop < 0 && stage_records[stage][k].drop) first_drop = k;
            end
            if (first_pass >= 0 && stage_records[stage][first_pass].processed && $urandom_range(
                    99
                ) < pass_chance) begin
              pass[stage] = 1'b1;
              pass_bank[stage] = stage_records[stage][first_pass].bank;
              moving[stage] = stage_records[stage][first_pass];
              stage_records[stage].delete(first_pass);
              if (first_drop > first_pass) first_drop--;
            end
            if (first_drop >= 0 && stage_records[stage][first_drop].processed && $urandom_range(
                    99
                ) < drop_chance) begin
              drop[stage] = 1'b1;
              stage_records[stage].delete(first_drop);
            end
          end

          // Records move on after this cycle's handshakes
          for (int stage = 0; stage < SWAP_STAGES; stage++) begin
            if (pass[stage]) begin
              if (stage < SWAP_STAGES - 1) begin
                record_t next;
                next = '{
                    bank: moving[stage].bank,
                    processed: 1'b0,
                    drop: ($urandom_range(3) == 0) && stage < SWAP_STAGES - 2
                };
                stage_records[stage+1].push_back(next);
              end else if (moving[stage].bank == vif.csr.active_bank) begin
                new_decided_at = cycle_count;
              end
            end
          end

          // Processing in order, at most one record per stage and cycle
          for (int stage = 0; stage < SWAP_STAGES; stage++) begin
            foreach (stage_records[stage][k]) begin
              if (!stage_records[stage][k].processed) begin
                if ($urandom_range(1) == 0) stage_records[stage][k].processed = 1'b1;
                break;
              end
            end
          end

          if ($urandom_range(99) < accept_chance && stage_records[0].size() < 12) begin
            accept = 1'b1;
            stage_records[0].push_back('{bank: vif.csr.active_bank, processed: 1'b0,
                                       drop: $urandom_range(3) == 0});
          end
        end

        vif.accept     = accept;
        vif.pass_valid = pass;
        vif.pass_bank  = pass_bank;
        vif.drop_valid = drop;

        if (!pipeline_empty()) quiet_since = cycle_count + 1;

        // Checked one cycle later, at the next negedge, on registered state
        if (vif.rst_n && pipeline_on && swap_checks_armed) begin
          bit old_bank;
          old_bank = !vif.csr.active_bank;
          if (old_in_use(old_bank) || vif.gate_hold) begin
            check(vif.swap_pending, "swap_pending cleared while the old bank is in use");
            swap_checks_pending++;
          end else if (cycle_count >= gate_free_at + SWAP_CLEAR_BOUND &&
                       (cycle_count >= quiet_since + SWAP_CLEAR_BOUND ||
                        (new_decided_at > swap_at && cycle_count >= new_decided_at + SWAP_CLEAR_BOUND))) begin
            check(!vif.swap_pending, $sformatf(
                  "swap_pending still set at cycle %0d, quiet since %0d, new decided at %0d",
                  cycle_count,
                  quiet_since,
                  new_decided_at
                  ));
            swap_checks_clear++;
          end
        end
      end
    endtask

    bit     swap_checks_armed;
    longint swap_at;
    longint gate_free_at;

    task automatic swap_access_rules();
      // Shadow thresholds, command and banked table commands are refused
      for (int c = 0; c < 8; c++) write_reg(A_CLASS_MIN + 4 * c, $urandom);
      read_reg(A_CLASS_MIN + 4 * $urandom_range(7));
      read_reg(A_PORT_MIN + 4 * $urandom_range(CFG.ports - 1));
      write_reg(A_PORT_MIN, $urandom);
      read_reg(A_ALPHA);
      write_reg(A_ALPHA, $urandom);
      read_reg(A_MARKED_ALPHA);
      write_reg(A_MARKED_ALPHA, $urandom);
      write_reg(A_COMMAND, 32'h4);
      write_reg(A_COMMAND, 32'h6);
      write_reg(A_TBL_SELECT, 0);
      write_reg(A_TBL_INDEX, $urandom);
      write_reg(A_TBL_DATA, $urandom);
      write_reg(A_TBL_COMMAND, 1);
      write_reg(A_TBL_COMMAND, 0);
      read_reg(A_TBL_SELECT);

      // Tables without banks and other registers are served
      write_reg(A_TBL_SELECT, 5);
      write_reg(A_TBL_COMMAND, 0);
      wait_table_idle();
      read_reg(A_TBL_DATA);
      write_reg(A_TBL_SELECT, 0);
      write_reg(A_COMMAND, 32'h2);
      write_reg(A_SCRATCH, $urandom);
      read_reg(A_STATUS);
      read_reg(A_IRQ_STATUS);
    endtask

    task automatic test_swap(int rounds);
      write_reg(A_IRQ_ENABLE, 32'h10);
      fork
        run_pipeline();
      join_none

      for (int round = 0; round < rounds; round++) begin
        int unsigned waited;

        // Fill the shadow bank, then open the pipeline and swap under traffic
        for (int c = 0; c < 8; c++) write_reg(A_CLASS_MIN + 4 * c, $urandom);
        write_reg(A_ALPHA, $urandom);
        pass_chance   = 20 + $urandom_range(60);
        drop_chance   = 20 + $urandom_range(60);
        accept_chance = (round % 3 == 0) ? 0 : 20 + $urandom_range(40);
        pipeline_on   = 1'b1;
        repeat (40) @(negedge vif.clk);

        // Even rounds hold the gates, so the swap stays pending for the
        // access checks. Some rounds also stall every handshake.
        vif.gate_hold   = (round % 2 == 0);
        model.swap_hold = vif.gate_hold;
        if (round % 4 < 2) pass_chance = 0;
        gate_free_at = vif.gate_hold ? 64'h7FFF_FFFF_FFFF : cycle_count;
        write_reg(A_COMMAND, 32'h4);
        swap_at = cycle_count;
        swap_checks_armed = 1'b1;

        if (model.swap_hold) begin
          check(vif.swap_pending, "swap_pending low after a swap with the gates held");
          check_irq();
          swap_access_rules();
        end

        // Release the gates and the stalls, and wait for the end of pending
        pass_chance   = 30 + $urandom_range(60);
        vif.gate_hold = 1'b0;
        gate_free_at  = cycle_count;
        waited        = 0;
        while (vif.swap_pending) begin
          @(negedge vif.clk);
          waited++;
          check(waited < 100000, "swap_pending never cleared");
        end
        repeat (20) @(negedge vif.clk);
        swap_checks_armed = 1'b0;
        if (model.swap_hold) begin
          model.swap_pending = 1'b0;
          model.swap_hold    = 1'b0;
          model.irq_event(IRQ_SWAP_DONE);
        end
        $display("swap round %0d: pending for %0d cycles after release", round, waited);

        read_reg(A_STATUS);
        read_reg(A_IRQ_STATUS);
        check_irq();
        for (int c = 0; c < 8; c++) read_reg(A_CLASS_MIN + 4 * c);
        read_reg(A_ALPHA);
        write_reg(A_TBL_COMMAND, 1);
        wait_table_idle();
        write_reg(A_IRQ_STATUS, 32'h10);
        check_irq();

        // Drain the pipeline before the next round
        accept_chance = 0;
        pass_chance   = 100;
        drop_chance   = 100;
        while (!pipeline_empty()) @(negedge vif.clk);
        repeat (4) @(negedge vif.clk);
        pipeline_on = 1'b0;
      end
      $display("swap checks: %0d while pending, %0d after the bound", swap_checks_pending,
               swap_checks_clear);
      check(swap_checks_pending > 0 && swap_checks_clear > 0, "swap rules never exercised");
    endtask

    // ===========================================================================
    // Flag event meeting its clear
    // ===========================================================================
    // With the FCS flag raised in every cycle, each clear of it meets an event
    // in the cycle it executes, whichever cycle that is. The flag must stay
    // set, so irq never drops for a cycle.

    // ===========================================================================
    // Two channels per port
    // ===========================================================================

    // Bits at or above CFG.ports are driven too, and HOLD_STATUS must not show them
    function automatic void set_hold_request(bit [15:0] value);
      model.hold_request      = value;
      vif.status.hold_request = MAX_PORTS'(value);
    endfunction

    task automatic test_channels();
      bit [15:0] patterns[$];

      // HOLD_STATUS follows the live request of every port
      patterns = '{16'h0000, 16'hFFFF, 16'h0001, 16'h8000, 16'h00FF, 16'hA5A5};
      for (int i = 0; i < 10; i++) patterns.push_back(16'($urandom));
      foreach (patterns[i]) begin
        set_hold_request(patterns[i]);
        read_reg(A_HOLD_STATUS);
      end
      for (int port = 0; port < int'(CFG.ports); port++) begin
        set_hold_request(16'(1) << port);
        read_reg(A_HOLD_STATUS);
      end
      write_reg(A_HOLD_STATUS, 32'hFFFF_FFFF);
      set_hold_request('0);
      read_reg(A_HOLD_STATUS);

      // PORT_HOLDOVER of every port, reset value first
      for (int port = 0; port < int'(CFG.ports); port++) read_reg(port_cfg_addr(port, 6));
      for (int port = 0; port < int'(CFG.ports); port++) begin
        write_reg(port_cfg_addr(port, 6), $urandom);
        read_reg(port_cfg_addr(port, 6));
      end
      write_reg(port_cfg_addr(0, 6), 32'hFFFF_FFFF);
      write_reg(port_cfg_addr(int'(CFG.ports) - 1, 6), 32'h0000_0000);
      read_reg(port_cfg_addr(0, 6));
      read_reg(port_cfg_addr(int'(CFG.ports) - 1, 6));

      // Each kind raised by the preemptable channel alone sets its flag
      write_reg(A_IRQ_ENABLE, 32'h3F);
      for (int kind = 0; kind < 3; kind++) begin
        int port;
        write_reg(A_IRQ_STATUS, 32'h3F);
        read_reg(A_IRQ_STATUS);
        check_irq();
        port = $urandom_range(CFG.ports - 1);
        one_event_port    = port;
        one_event_kind    = kind;
        one_event_pending = 1'b1;
        while (one_event_pending) @(negedge vif.clk);
        wait_quiet();
        read_reg(A_IRQ_STATUS);
        read_reg(port_count_addr(port, kind));
        check_irq();
      end

      // Both channels of one port in every cycle, so every counter of the
      // port steps by two
      for (int round = 0; round < 4; round++) begin
        int port;
        port = (round == 0) ? 0 : $urandom_range(CFG.ports - 1);
        for (int kind = 0; kind < 3; kind++) write_reg(port_count_addr(port, kind), $urandom);
        both_channels_port = port;
        repeat (20 + $urandom_range(40)) @(negedge vif.clk);
        both_channels_port = -1;
        wait_quiet();
        for (int kind = 0; kind < 3; kind++) read_reg(port_count_addr(port, kind));
        read_reg(A_IRQ_STATUS);
      end

      // A load of a counter while both channels count
      for (int i = 0; i < 6; i++) begin
        result_t        result;
        bit      [31:0] base;
        bit      [31:0] count_before;
        bit      [31:0] count_after;
        int             port;
        int             addr;

        port               = $urandom_range(CFG.ports - 1);
        addr               = port_count_addr(port, $urandom_range(2));
        base               = 32'hFFFF_FFFF - $urandom_range(500);
        count_before       = model.value[addr];
        both_channels_port = port;
        apb(1'b1, addr, base, 4'hF, result);
        check(!result.err, "counter load");
        count_after        = model.value[addr];
        both_channels_port = -1;
        wait_quiet();
        apb(1'b0, addr, 0, 4'hF, result);
        check(!result.err, "counter read");
        check(result.rdata - base <= model.value[addr] - count_before, $sformatf(
              "counter %h: %h after load of %h, more than %0d events",
              addr,
              result.rdata,
              base,
              model.value[addr] - count_before
              ));
        check(result.rdata - base >= model.value[addr] - count_after, $sformatf(
              "counter %h: %h after load of %h, fewer than %0d events",
              addr,
              result.rdata,
              base,
              model.value[addr] - count_after
              ));
        check((result.rdata - base) % 2 == 0, $sformatf(
              "counter %h: odd step %0d with two events in every cycle", addr, result.rdata - base));
        model.value[addr] = result.rdata;
      end
      check_irq();
    endtask

    task automatic test_irq_meet(int clears);
      int unsigned low_cycles;
      bit          watching;

      write_reg(A_IRQ_ENABLE, 32'(1) << IRQ_FCS_ERROR);
      fcs_every_cycle = 1'b1;
      repeat (16) @(posedge vif.clk);
      check(vif.irq, "irq low while the FCS flag is raised in every cycle");

      low_cycles = 0;
      watching   = 1'b1;
      fork
        while (watching) begin
          @(posedge vif.clk);
          if (!vif.irq) low_cycles++;
        end
      join_none
      for (int i = 0; i < clears; i++) begin
        write_reg(A_IRQ_STATUS, 32'(1) << IRQ_FCS_ERROR);
        repeat ($urandom_range(6)) @(posedge vif.clk);
      end
      repeat (8) @(posedge vif.clk);
      watching = 1'b0;
      check(low_cycles == 0, $sformatf(
            "irq low for %0d cycles while clears met FCS events", low_cycles));
      read_reg(A_IRQ_STATUS);

      // Without events the same clear takes the flag and irq down
      fcs_every_cycle = 1'b0;
      repeat (8) @(posedge vif.clk);
      write_reg(A_IRQ_STATUS, 32'(1) << IRQ_FCS_ERROR);
      repeat (8) @(posedge vif.clk);
      read_reg(A_IRQ_STATUS);
      check(!vif.irq, "irq high after the FCS flag was cleared");
      check_irq();
    endtask

    // ===========================================================================
    // Sequence
    // ===========================================================================

    task automatic run(string test_name, int unsigned seed);
      if (!$value$plusargs("table_delay=%d", table_delay_max)) table_delay_max = 64;
      init_delay              = 100 + $urandom_range(200);

      vif.status              = '0;
      vif.tbl_rsp             = '0;
      model.free_count        = '0;
      model.descriptor_inside = 1'b0;
      events_on               = 1'b0;
      both_channels_port      = -1;
      one_event_pending       = 1'b0;
      vif.accept              = 1'b0;
      vif.pass_valid          = '0;
      vif.pass_bank           = '0;
      vif.drop_valid          = '0;
      vif.gate_hold           = 1'b0;

      fork
        run_core_environment();
        run_command_monitor();
        run_responder();
      join_none

      // Both resets from time zero, released at unrelated times
      vif.rst_n   = 1'b0;
      vif.presetn = 1'b0;
      fork
        core_init_sequence();
      join_none
      #(20000 + $urandom_range(5000));
      vif.presetn = 1'b1;
      #($urandom_range(9000));
      vif.rst_n = 1'b1;
      wait_init();

      $display("test %s, seed %0d, pclk %0d ps, clk %0d ps", test_name, seed, 2 * pclk_half_ps,
               2 * CLK_HALF_PS);

      case (test_name)
        "reset":      test_reset_values();
        "rw": begin
          test_reset_values();
          test_read_write(400);
        end
        "errors":     test_errors();
        "table": begin
          table_delay_max = 300;
          test_table(60);
          table_delay_max = 0;
          test_table(20);
        end
        "counters": begin
          test_counters();
          test_counter_load_under_events();
        end
        "commands":   test_commands();
        "core_reset": test_core_reset(12);
        "apb_reset":  test_apb_reset(30);
        "swap":       test_swap(12);
        "irq_meet":   test_irq_meet(40);
        "channels":   test_channels();
        "all": begin
          test_reset_values();
          test_read_write(200);
          test_errors();
          test_table(20);
          test_counters();
          test_channels();
          test_commands();
          test_core_reset(4);
          test_apb_reset(10);
        end
        default: begin
          $display("TEST FAILED unknown test %s", test_name);
          $fatal(1, "unknown test");
        end
      endcase

      wait_table_idle();
      $display("table operations %0d, accesses refused before init_done %0d", table_ops,
               early_accesses);
      $display("TEST PASSED checks=%0d", checks);
    endtask

  endclass

endpackage
