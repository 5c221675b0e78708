// =============================================================================
// regs_model_pkg.sv : reference model of the register map
// =============================================================================

package regs_model_pkg;

  import cht_pkg::*;

  typedef enum {
    ACC_RW,
    ACC_RO,
    ACC_WO,
    ACC_W1C,
    ACC_LIVE
  } access_e;

  // Register addresses
  localparam int A_ID = 'h0000;
  localparam int A_BUILD_PORTS = 'h0004;
  localparam int A_BUILD_LINE_RATE = 'h0008;
  localparam int A_BUILD_STREAMS = 'h000C;
  localparam int A_BUILD_METERS = 'h0010;
  localparam int A_BUILD_DESCRIPTORS = 'h0014;
  localparam int A_SCRATCH = 'h0018;
  localparam int A_CONTROL = 'h0020;
  localparam int A_PRESCALE = 'h0024;
  localparam int A_TAG_ETHERTYPE = 'h0028;
  localparam int A_MAX_FRAME = 'h002C;
  localparam int A_COMMAND = 'h0030;
  localparam int A_TIME_LOAD_VALUE = 'h0034;
  localparam int A_STATUS = 'h0040;
  localparam int A_NOW = 'h0044;
  localparam int A_CAPTURE_LOCAL = 'h0048;
  localparam int A_CAPTURE_SYNC_LOW = 'h004C;
  localparam int A_CAPTURE_SYNC_HIGH = 'h0050;
  localparam int A_CAPTURE_SYNC_VALID = 'h0054;
  localparam int A_FREE_COUNT = 'h0058;
  localparam int A_HOLD_STATUS = 'h005C;
  localparam int A_IRQ_STATUS = 'h0060;
  localparam int A_IRQ_ENABLE = 'h0064;
  localparam int A_IRQ_DROP_SELECT = 'h0068;
  localparam int A_TBL_SELECT = 'h0080;
  localparam int A_TBL_INDEX = 'h0084;
  localparam int A_TBL_DATA = 'h0088;
  localparam int A_TBL_COMMAND = 'h0098;
  localparam int A_TBL_STATUS = 'h009C;
  localparam int A_DROP_COUNT = 'h0100;
  localparam int A_PORT_COUNT = 'h0200;
  localparam int A_PORT_CFG = 'h1000;
  localparam int A_CLASS_MIN = 'h2000;
  localparam int A_PORT_MIN = 'h2040;
  localparam int A_ALPHA = 'h2080;
  localparam int A_MARKED_ALPHA = 'h2084;

  localparam int DROP_REASONS = 12;
  localparam int IRQ_DROP = 0;
  localparam int IRQ_FCS_ERROR = 1;
  localparam int IRQ_READ_ERROR = 2;
  localparam int IRQ_LENGTH_ERROR = 3;
  localparam int IRQ_SWAP_DONE = 4;
  localparam int IRQ_TABLE_DONE = 5;

  function automatic int drop_count_addr(int reason);
    return A_DROP_COUNT + 4 * reason;
  endfunction

  // kind 0 FCS, 1 read, 2 length
  function automatic int port_count_addr(int port, int kind);
    return A_PORT_COUNT + 16 * port + 4 * kind;
  endfunction

  // field 0 edit mode, 1 PCP map, 2 LC map, 3 shaped, 4 byte limit, 5 ticks,
  // 6 holdover
  function automatic int port_cfg_addr(int port, int field);
    return A_PORT_CFG + 32 * port + 4 * field;
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================

  class regs_model;
    cht_cfg_t        cfg;
    access_e         access[int];
    bit       [31:0] mask[int];
    bit       [31:0] reset_value[int];
    bit              banked[int];
    bit       [31:0] value[int];
    bit       [31:0] bank_value         [2][int];
    bit              active_bank;
    bit       [15:0] tables_present;

    // Live values supplied by the testbench
    bit              init_done;
    bit       [14:0] free_count;
    bit       [15:0] hold_request;
    bit              descriptor_inside;
    bit       [31:0] capture_local;
    bit       [63:0] capture_sync;
    bit              capture_sync_valid;
    bit              table_busy;

    // Swap: pending as the testbench expects it, and whether the testbench
    // holds the swap open (otherwise it ends before the next access)
    bit              swap_pending;
    bit              swap_hold;

    function new(cht_cfg_t cfg);
      this.cfg = cfg;
      tables_present = 16'h0021;
      build();
      reset();
    endfunction

    function void add(int addr, access_e kind, bit [31:0] field_mask, bit [31:0] reset_val,
                      bit is_banked = 0);
      access[addr]      = kind;
      mask[addr]        = field_mask;
      reset_value[addr] = reset_val;
      banked[addr]      = is_banked;
    endfunction

    function bit [31:0] ticks_reset();
      real ticks;
      ticks = 8.0 * 480.0 / real'(cfg.line_rate_mbps) * 65536.0;
      return 32'($rtoi(ticks + 0.5));
    endfunction

    // PORT_HOLDOVER reset values as the specification lists them
    function bit [31:0] holdover_reset();
      unique case (cfg.line_rate_mbps)
        10000:   return 1234;
        2500:    return 4935;
        default: $fatal(1, "no holdover reset value for this line rate");
      endcase
      return 0;
    endfunction

    function void build();
      add(A_ID, ACC_RO, 32'hFFFF_FFFF, 32'h4354_4D01);
      add(A_BUILD_PORTS, ACC_RO, 32'hFFFF_FFFF,
          (cfg.traffic_classes << 16) | (cfg.latency_classes << 8) | cfg.ports);
      add(A_BUILD_LINE_RATE, ACC_RO, 32'hFFFF_FFFF, cfg.line_rate_mbps);
      add(A_BUILD_STREAMS, ACC_RO, 32'hFFFF_FFFF, cfg.streams);
      add(A_BUILD_METERS, ACC_RO, 32'hFFFF_FFFF, cfg.meters);
      add(A_BUILD_DESCRIPTORS, ACC_RO, 32'hFFFF_FFFF, cfg.descriptors);
      add(A_SCRATCH, ACC_RW, 32'hFFFF_FFFF, 0);
      add(A_CONTROL, ACC_RW, 32'h0000_0001, 1);
      add(A_PRESCALE, ACC_RW, 32'h0000_FFFF, 1);
      add(A_TAG_ETHERTYPE, ACC_RW, 32'h0000_FFFF, 32'h88B5);
      add(A_MAX_FRAME, ACC_RW, 32'h0000_3FFF, 1522);
      add(A_COMMAND, ACC_WO, 32'h0000_0007, 0);
      add(A_TIME_LOAD_VALUE, ACC_RW, 32'hFFFF_FFFF, 0);
      add(A_STATUS, ACC_LIVE, 0, 0);
      add(A_NOW, ACC_LIVE, 0, 0);
      add(A_CAPTURE_LOCAL, ACC_LIVE, 0, 0);
      add(A_CAPTURE_SYNC_LOW, ACC_LIVE, 0, 0);
      add(A_CAPTURE_SYNC_HIGH, ACC_LIVE, 0, 0);
      add(A_CAPTURE_SYNC_VALID, ACC_LIVE, 0, 0);
      add(A_FREE_COUNT, ACC_LIVE, 0, 0);
      add(A_HOLD_STATUS, ACC_LIVE, 0, 0);
      add(A_IRQ_STATUS, ACC_W1C, 32'h0000_003F, 0);
      add(A_IRQ_ENABLE, ACC_RW, 32'h0000_003F, 0);
      add(A_IRQ_DROP_SELECT, ACC_RW, 32'h0000_0FFF, 32'h0FFE);
      add(A_TBL_SELECT, ACC_RW, 32'h0000_000F, 0);
      add(A_TBL_INDEX, ACC_RW, 32'h0000_FFFF, 0);
      for (int k = 0; k < 4; k++) add(A_TBL_DATA + 4 * k, ACC_RW, 32'hFFFF_FFFF, 0);
      add(A_TBL_COMMAND, ACC_WO, 32'h0000_0001, 0);
      add(A_TBL_STATUS, ACC_LIVE, 0, 0);
      for (int r = 0; r < DROP_REASONS; r++) add(drop_count_addr(r), ACC_RW, 32'hFFFF_FFFF, 0);
      for (int p = 0; p < int'(cfg.ports); p++) begin
        for (int k = 0; k < 3; k++) add(port_count_addr(p, k), ACC_RW, 32'hFFFF_FFFF, 0);
        add(port_cfg_addr(p, 0), ACC_RW, 32'h0000_0003, 0);
        add(port_cfg_addr(p, 1), ACC_RW, 32'h00FF_FFFF, 32'h006D_2240);
        add(port_cfg_addr(p, 2), ACC_RW, 32'h0000_0FFF, 32'h0000_0977);
        add(port_cfg_addr(p, 3), ACC_RW, 32'h0000_00FF, 32'h0000_00F0);
        add(port_cfg_addr(p, 4), ACC_RW, 32'h0000_FFFF, 192);
        add(port_cfg_addr(p, 5), ACC_RW, 32'h00FF_FFFF, ticks_reset());
        add(port_cfg_addr(p, 6), ACC_RW, 32'h0000_FFFF, holdover_reset());
        add(A_PORT_MIN + 4 * p, ACC_RW, 32'h0000_7FFF, 32, 1);
      end
      for (int c = 0; c < 8; c++) add(A_CLASS_MIN + 4 * c, ACC_RW, 32'h0000_7FFF, 8, 1);
      add(A_ALPHA, ACC_RW, 32'hFFFF_FFFF, 32'h0000_0000, 1);
      add(A_MARKED_ALPHA, ACC_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1);
    endfunction

    function void reset();
      foreach (access[addr]) begin
        value[addr]         = reset_value[addr];
        bank_value[0][addr] = reset_value[addr];
        bank_value[1][addr] = reset_value[addr];
      end
      active_bank  = 0;
      table_busy   = 0;
      swap_pending = 0;
    endfunction

    function bit mapped(int addr);
      return access.exists(addr);
    endfunction

    function bit is_counter(int addr);
      if (addr >= A_DROP_COUNT && addr < A_DROP_COUNT + 4 * DROP_REASONS) return 1;
      return addr >= A_PORT_COUNT && addr < A_PORT_COUNT + 16 * int'(cfg.ports) &&
             (addr % 16) != 12;
    endfunction

    function bit is_threshold(int addr);
      return addr >= A_CLASS_MIN && addr <= A_MARKED_ALPHA && banked.exists(addr) && banked[addr];
    endfunction

    function bit is_banked_table(bit [3:0] table_id);
      return table_id inside {0, 1, 2, 4, 6, 7};
    endfunction

    function bit idle();
      return get(A_CONTROL) [0] == 0 && !descriptor_inside && 32'(free_count) == cfg.descriptors;
    endfunction

    function bit [31:0] get(int addr);
      if (banked[addr]) return bank_value[!active_bank][addr];
      return value[addr];
    endfunction

    function void set(int addr, bit [31:0] data);
      if (banked[addr]) bank_value[!active_bank][addr] = data & mask[addr];
      else value[addr] = data & mask[addr];
    endfunction

    // Value used by the core, bank given for banked registers
    function bit [31:0] core_value(int addr, bit bank);
      if (banked[addr]) return bank_value[bank][addr];
      return value[addr];
    endfunction

    // Expected PSLVERR of a write. Nothing is changed.
    function bit write_error(int addr, bit [31:0] data, bit [3:0] strb);
      if (!init_done) return 1;
      if (addr[1:0] != 0 || !mapped(addr & ~3)) return 1;
      if (strb != 4'hF) return 1;
      if (access[addr] inside {ACC_RO, ACC_LIVE}) return 1;
      if (addr == A_PRESCALE && data[15:0] == 0) return 1;
      if (addr >= A_PORT_CFG && addr < A_PORT_CFG + 32 * int'(cfg.ports) &&
          (addr % 32) == 0 && data[1:0] == 3)
        return 1;
      if (addr == A_TBL_SELECT && !tables_present[data[3:0]]) return 1;
      if (addr == A_COMMAND && data[0] && !idle()) return 1;
      if (swap_pending) begin
        if (addr == A_COMMAND && data[2]) return 1;
        if (is_threshold(addr)) return 1;
        if (addr == A_TBL_COMMAND && is_banked_table(value[A_TBL_SELECT][3:0])) return 1;
      end
      return 0;
    endfunction

    // Apply an accepted write. Returns the commands issued.
    function bit [2:0] write(int addr, bit [31:0] data);
      bit [2:0] commands;
      commands = '0;
      unique case (access[addr])
        ACC_RW:  set(addr, data);
        ACC_W1C: value[addr] = value[addr] & ~(data & mask[addr]);
        ACC_WO: begin
          if (addr == A_COMMAND) begin
            commands = data[2:0];
            if (data[2]) begin
              active_bank = !active_bank;
              if (swap_hold) swap_pending = 1;
              else value[A_IRQ_STATUS][IRQ_SWAP_DONE] = 1;
            end
          end
        end
        default: ;
      endcase
      return commands;
    endfunction

    function bit read_error(int addr);
      if (!init_done) return 1;
      if (addr[1:0] != 0 || !mapped(addr & ~3)) return 1;
      return swap_pending && is_threshold(addr);
    endfunction

    // Expected read data of a register that is not live
    function bit [31:0] read(int addr);
      if (access[addr] == ACC_WO) return 0;
      return get(addr);
    endfunction

    // Live read data except NOW and TBL_STATUS, which the testbench ranges
    function bit [31:0] read_live(int addr);
      unique case (addr)
        A_STATUS:             return {28'd0, idle(), active_bank, swap_pending, init_done};
        A_CAPTURE_LOCAL:      return capture_local;
        A_CAPTURE_SYNC_LOW:   return capture_sync[31:0];
        A_CAPTURE_SYNC_HIGH:  return capture_sync[63:32];
        A_CAPTURE_SYNC_VALID: return 32'(capture_sync_valid);
        A_FREE_COUNT:         return 32'(free_count);
        A_HOLD_STATUS:        return 32'(hold_request) & ((32'(1) << cfg.ports) - 1);
        default:              return 0;
      endcase
    endfunction

    // Events seen by the core, one or two in a cycle
    function void count(int addr, int events = 1);
      value[addr] = value[addr] + 32'(events);
    endfunction

    function void irq_event(int bit_index);
      value[A_IRQ_STATUS][bit_index] = 1;
    endfunction

    function bit irq_expected();
      return |(value[A_IRQ_STATUS] & value[A_IRQ_ENABLE]);
    endfunction
  endclass

endpackage
