// =============================================================================
// cht_regs_core.sv : core-side register bank and table window
// =============================================================================

module cht_regs_core
  import cht_pkg::*;
#(
    parameter cht_cfg_t        CFG    = CHT_LARGE,
    parameter logic     [15:0] TABLES = 16'h0021,
    parameter logic     [15:0] BANKED = 16'h00D7
) (
    input logic clk,
    input logic rst_n,

    // Request from the APB side, payload held while req is high
    input logic                    req_sync,
    input logic [  APB_ADDR_W-1:0] req_addr,
    input logic [  APB_DATA_W-1:0] req_wdata,
    input logic                    req_write,
    input logic [APB_DATA_W/8-1:0] req_strb,

    // Answer to the APB side, response held while ack is high
    output logic                  ack,
    output logic                  core_alive,
    output logic [APB_DATA_W-1:0] rsp_rdata,
    output logic                  rsp_err,

    // Core
    output cht_csr_t     csr,
    output cht_ctl_t     ctl,
    output cht_tbl_req_t tbl_req,
    input  cht_tbl_rsp_t tbl_rsp,
    input  cht_status_t  status,
    output logic         irq
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int PORT_IDX_W = $clog2(CFG.ports);
  localparam int CORE_MHZ = 480;
  localparam int IRQ_BITS = 6;
  localparam int TBL_WORDS = TBL_DATA_W / APB_DATA_W;

  localparam logic [31:0] ID_VALUE = 32'h4354_4D01;

  // Ticks per byte at one tick per core cycle, Q8.16 rounded to nearest
  localparam longint LINE_RATE = longint'(CFG.line_rate_mbps);
  localparam longint TICKS_Q16 = (longint'(8 * CORE_MHZ) * 65536 * 2 + LINE_RATE) / (2 * LINE_RATE);

  // Wire time of a 1,522-byte frame with preamble and gap, in ns rounded up
  localparam longint HOLDOVER_BITS = longint'(8 * (1522 + 20)) * 1000;
  localparam longint HOLDOVER_NS = (HOLDOVER_BITS + LINE_RATE - 1) / LINE_RATE;

  localparam cht_port_csr_t PORT_RESET = '{
      edit_mode: EDIT_TRANSPARENT,
      pcp_tc_map: 24'h6D_2240,
      lc_tc_map: 12'h977,
      tc_shaped: 8'hF0,
      byte_limit: LIMIT_W'(192),
      ticks_per_byte: RATE_W'(TICKS_Q16),
      holdover: HOLDOVER_W'(HOLDOVER_NS)
  };

  localparam cht_buffer_csr_t BUFFER_RESET = '{
      class_min: {NUM_TC{COUNT_W'(8)}},
      port_min: {MAX_PORTS{COUNT_W'(32)}},
      alpha: {NUM_TC{4'h0}},
      marked_alpha: {NUM_TC{4'hF}}
  };

  localparam logic [15:0] TAG_ETHERTYPE_RESET = 16'h88B5;
  localparam logic [11:0] DROP_SELECT_RESET = 12'hFFE;

  // IRQ_STATUS bits
  localparam int IRQ_DROP = 0;
  localparam int IRQ_FCS_ERROR = 1;
  localparam int IRQ_READ_ERROR = 2;
  localparam int IRQ_LENGTH_ERROR = 3;
  localparam int IRQ_SWAP_DONE = 4;
  localparam int IRQ_TABLE_DONE = 5;

  // COMMAND bits
  localparam int CMD_TIME_LOAD = 0;
  localparam int CMD_CAPTURE = 1;
  localparam int CMD_SWAP = 2;

  // Counter groups
  localparam logic [1:0] GROUP_DROP = 2'd0;
  localparam logic [1:0] GROUP_FCS = 2'd1;
  localparam logic [1:0] GROUP_READ = 2'd2;
  localparam logic [1:0] GROUP_LENGTH = 2'd3;

  typedef enum logic [5:0] {
    R_NONE,
    R_ID,
    R_BUILD_PORTS,
    R_BUILD_LINE_RATE,
    R_BUILD_STREAMS,
    R_BUILD_METERS,
    R_BUILD_DESCRIPTORS,
    R_SCRATCH,
    R_CONTROL,
    R_PRESCALE,
    R_TAG_ETHERTYPE,
    R_MAX_FRAME,
    R_COMMAND,
    R_TIME_LOAD_VALUE,
    R_STATUS,
    R_NOW,
    R_CAPTURE_LOCAL,
    R_CAPTURE_SYNC_LOW,
    R_CAPTURE_SYNC_HIGH,
    R_CAPTURE_SYNC_VALID,
    R_FREE_COUNT,
    R_HOLD_STATUS,
    R_IRQ_STATUS,
    R_IRQ_ENABLE,
    R_IRQ_DROP_SELECT,
    R_TBL_SELECT,
    R_TBL_INDEX,
    R_TBL_DATA,
    R_TBL_COMMAND,
    R_TBL_STATUS,
    R_DROP_COUNT,
    R_FCS_ERROR_COUNT,
    R_READ_ERROR_COUNT,
    R_LENGTH_ERROR_COUNT,
    R_PORT_EDIT_MODE,
    R_PORT_PCP_TC_MAP,
    R_PORT_LC_TC_MAP,
    R_PORT_TC_SHAPED,
    R_PORT_BYTE_LIMIT,
    R_PORT_TICKS_PER_BYTE,
    R_PORT_HOLDOVER,
    R_CLASS_MIN,
    R_PORT_MIN,
    R_ALPHA,
    R_MARKED_ALPHA
  } reg_e;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DECODE,
    ST_EXECUTE,
    ST_ACK
  } state_e;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  state_e                                                 state;
  logic                                                   abandoned;

  logic            [      APB_ADDR_W-1:0]                 cmd_addr;
  logic            [      APB_DATA_W-1:0]                 cmd_wdata;
  logic                                                   cmd_write;
  logic            [    APB_DATA_W/8-1:0]                 cmd_strb;

  reg_e                                                   decode_kind;
  logic            [                 3:0]                 decode_index;
  logic                                                   decode_read_only;
  logic                                                   decode_bad_value;
  reg_e                                                   kind;
  logic            [                 3:0]                 index;
  logic                                                   decode_error;

  logic                                                   window_access;
  logic                                                   swap_access;
  logic                                                   blocked;
  logic                                                   fire;
  logic                                                   all_free;
  logic                                                   idle;
  logic                                                   time_load_refused;
  logic                                                   swap_refused;
  logic                                                   swap_pending_q;
  logic                                                   error;
  logic                                                   apply;
  logic            [      APB_DATA_W-1:0]                 read_value;

  // Register storage
  logic            [                31:0]                 scratch;
  logic                                                   intake_enable;
  logic            [                15:0]                 prescale;
  logic            [                15:0]                 tag_ethertype;
  len_t                                                   max_frame;
  logic                                                   active_bank;
  time_t                                                  time_load_value;
  logic            [        IRQ_BITS-1:0]                 irq_status;
  logic            [        IRQ_BITS-1:0]                 irq_enable;
  logic            [NUM_DROP_REASONS-1:0]                 drop_select;
  logic            [                 3:0]                 tbl_select;
  logic            [     TBL_INDEX_W-1:0]                 tbl_index;
  logic            [       TBL_WORDS-1:0][APB_DATA_W-1:0] tbl_data;
  cht_port_csr_t   [       MAX_PORTS-1:0]                 port_cfg;
  cht_buffer_csr_t [                 1:0]                 buffer_bank;
  logic                                                   shadow;

  // Counters
  logic                                                   counter_load;
  logic            [                 1:0]                 counter_group;
  logic                                                   drop_event_q;
  drop_reason_e                                           drop_reason_q;
  logic            [        CHANNELS-1:0][ CFG.ports-1:0] fcs_error_q;
  logic            [        CHANNELS-1:0][ CFG.ports-1:0] read_error_q;
  logic            [        CHANNELS-1:0][ CFG.ports-1:0] length_error_q;
  logic            [NUM_DROP_REASONS-1:0][APB_DATA_W-1:0] drop_count;
  logic            [       CFG.ports-1:0][APB_DATA_W-1:0] fcs_count;
  logic            [       CFG.ports-1:0][APB_DATA_W-1:0] read_count;
  logic            [       CFG.ports-1:0][APB_DATA_W-1:0] length_count;

  logic            [        IRQ_BITS-1:0]                 irq_set;
  logic            [        IRQ_BITS-1:0]                 irq_clear;
  logic                                                   tbl_done;

  assign shadow        = !active_bank;
  assign all_free      = status.free_count == count_t'(CFG.descriptors);
  assign idle          = !intake_enable && !status.descriptor_inside && all_free;
  assign tbl_done      = tbl_req.valid && tbl_rsp.done;

  // ===========================================================================
  // Handshake and access sequence
  // ===========================================================================
  // An access whose request drops before it is executed (APB reset) is still
  // applied, but not acknowledged, so a later request is never answered with
  // an earlier response.

  // A swap also waits for a table operation, so that the operation lands in
  // the bank that was the shadow bank when it was issued and never in one
  // that a swap has made active or old
  assign window_access = kind inside {R_TBL_SELECT, R_TBL_INDEX, R_TBL_DATA, R_TBL_COMMAND};
  assign swap_access   = kind == R_COMMAND && cmd_write && cmd_wdata[CMD_SWAP];
  assign blocked       = (window_access || swap_access) && tbl_req.valid && status.init_done;
  assign fire          = (state == ST_EXECUTE) && !blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      abandoned  <= 1'b0;
      ack        <= 1'b0;
      core_alive <= 1'b0;
    end else begin
      core_alive <= 1'b1;

      unique case (state)
        ST_IDLE: begin
          if (req_sync) begin
            state     <= ST_DECODE;
            abandoned <= 1'b0;
          end
        end

        ST_DECODE: begin
          state <= ST_EXECUTE;
          if (!req_sync) begin
            abandoned <= 1'b1;
          end
        end

        ST_EXECUTE: begin
          if (!req_sync) begin
            abandoned <= 1'b1;
          end
          if (fire) begin
            if (abandoned || !req_sync) begin
              state <= ST_IDLE;
            end else begin
              state <= ST_ACK;
              ack   <= 1'b1;
            end
          end
        end

        ST_ACK: begin
          if (!req_sync) begin
            state <= ST_IDLE;
            ack   <= 1'b0;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // Payload sampled once the request has passed the synchronizer
  always_ff @(posedge clk) begin
    if (state == ST_IDLE && req_sync) begin
      cmd_addr  <= req_addr;
      cmd_wdata <= req_wdata;
      cmd_write <= req_write;
      cmd_strb  <= req_strb;
    end
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================

  always_comb begin
    logic [APB_ADDR_W-1:0] offset;

    offset       = {cmd_addr[APB_ADDR_W-1:2], 2'b00};
    decode_kind  = R_NONE;
    decode_index = '0;

    if (offset[15:8] == 8'h00) begin
      unique case (offset[7:0])
        8'h00:   decode_kind = R_ID;
        8'h04:   decode_kind = R_BUILD_PORTS;
        8'h08:   decode_kind = R_BUILD_LINE_RATE;
        8'h0C:   decode_kind = R_BUILD_STREAMS;
        8'h10:   decode_kind = R_BUILD_METERS;
        8'h14:   decode_kind = R_BUILD_DESCRIPTORS;
        8'h18:   decode_kind = R_SCRATCH;
        8'h20:   decode_kind = R_CONTROL;
        8'h24:   decode_kind = R_PRESCALE;
        8'h28:   decode_kind = R_TAG_ETHERTYPE;
        8'h2C:   decode_kind = R_MAX_FRAME;
        8'h30:   decode_kind = R_COMMAND;
        8'h34:   decode_kind = R_TIME_LOAD_VALUE;
        8'h40:   decode_kind = R_STATUS;
        8'h44:   decode_kind = R_NOW;
        8'h48:   decode_kind = R_CAPTURE_LOCAL;
        8'h4C:   decode_kind = R_CAPTURE_SYNC_LOW;
        8'h50:   decode_kind = R_CAPTURE_SYNC_HIGH;
        8'h54:   decode_kind = R_CAPTURE_SYNC_VALID;
        8'h58:   decode_kind = R_FREE_COUNT;
        8'h5C:   decode_kind = R_HOLD_STATUS;
        8'h60:   decode_kind = R_IRQ_STATUS;
        8'h64:   decode_kind = R_IRQ_ENABLE;
        8'h68:   decode_kind = R_IRQ_DROP_SELECT;
        8'h80:   decode_kind = R_TBL_SELECT;
        8'h84:   decode_kind = R_TBL_INDEX;
        8'h88, 8'h8C, 8'h90, 8'h94: begin
          decode_kind  = R_TBL_DATA;
          decode_index = 4'(offset[3:2] - 2'd2);
        end
        8'h98:   decode_kind = R_TBL_COMMAND;
        8'h9C:   decode_kind = R_TBL_STATUS;
        default: decode_kind = R_NONE;
      endcase
    end else if (offset[15:8] == 8'h01) begin
      if (32'(offset[7:2]) < NUM_DROP_REASONS) begin
        decode_kind  = R_DROP_COUNT;
        decode_index = offset[5:2];
      end
    end else if (offset[15:8] == 8'h02) begin
      if (32'(offset[7:4]) < CFG.ports) begin
        decode_index = offset[7:4];
        unique case (offset[3:2])
          2'd0:    decode_kind = R_FCS_ERROR_COUNT;
          2'd1:    decode_kind = R_READ_ERROR_COUNT;
          2'd2:    decode_kind = R_LENGTH_ERROR_COUNT;
          default: decode_kind = R_NONE;
        endcase
      end
    end else if (offset[15:9] == 7'b0001_000) begin
      if (32'(offset[8:5]) < CFG.ports) begin
        decode_index = offset[8:5];
        unique case (offset[4:2])
          3'd0:    decode_kind = R_PORT_EDIT_MODE;
          3'd1:    decode_kind = R_PORT_PCP_TC_MAP;
          3'd2:    decode_kind = R_PORT_LC_TC_MAP;
          3'd3:    decode_kind = R_PORT_TC_SHAPED;
          3'd4:    decode_kind = R_PORT_BYTE_LIMIT;
          3'd5:    decode_kind = R_PORT_TICKS_PER_BYTE;
          3'd6:    decode_kind = R_PORT_HOLDOVER;
          default: decode_kind = R_NONE;
        endcase
      end
    end else if (offset[15:8] == 8'h20) begin
      if (offset[7:5] == 3'd0) begin
        decode_kind  = R_CLASS_MIN;
        decode_index = {1'b0, offset[4:2]};
      end else if (offset[7:6] == 2'd1) begin
        if (32'(offset[5:2]) < CFG.ports) begin
          decode_kind  = R_PORT_MIN;
          decode_index = offset[5:2];
        end
      end else if (offset[7:0] == 8'h80) begin
        decode_kind = R_ALPHA;
      end else if (offset[7:0] == 8'h84) begin
        decode_kind = R_MARKED_ALPHA;
      end
    end
  end

  assign decode_read_only = decode_kind inside {
      R_ID, R_BUILD_PORTS, R_BUILD_LINE_RATE, R_BUILD_STREAMS, R_BUILD_METERS,
      R_BUILD_DESCRIPTORS, R_STATUS, R_NOW, R_CAPTURE_LOCAL, R_CAPTURE_SYNC_LOW,
      R_CAPTURE_SYNC_HIGH, R_CAPTURE_SYNC_VALID, R_FREE_COUNT, R_HOLD_STATUS, R_TBL_STATUS};

  always_comb begin
    decode_bad_value = 1'b0;
    unique case (decode_kind)
      R_PRESCALE:       decode_bad_value = cmd_wdata[15:0] == '0;
      R_PORT_EDIT_MODE: decode_bad_value = cmd_wdata[1:0] == 2'd3;
      R_TBL_SELECT:     decode_bad_value = !TABLES[cmd_wdata[3:0]];
      default:          decode_bad_value = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind         <= R_NONE;
      index        <= '0;
      decode_error <= 1'b0;
    end else if (state == ST_DECODE) begin
      kind <= decode_kind;
      index <= decode_index;
      decode_error <= cmd_addr[1:0] != 2'b00 || decode_kind == R_NONE ||
                      (cmd_write && (cmd_strb != 4'hF || decode_read_only || decode_bad_value));
    end
  end

  // ===========================================================================
  // Execute
  // ===========================================================================

  assign time_load_refused = kind == R_COMMAND && cmd_write && cmd_wdata[CMD_TIME_LOAD] && !idle;

  // The old bank stays closed to APB until the swap has drained
  assign swap_refused = status.swap_pending && (
      swap_access ||
      (kind == R_TBL_COMMAND && cmd_write && BANKED[tbl_select]) ||
      kind inside {R_CLASS_MIN, R_PORT_MIN, R_ALPHA, R_MARKED_ALPHA});

  assign error = decode_error || !status.init_done || time_load_refused || swap_refused;
  assign apply = fire && cmd_write && !error;

  // Read data
  always_comb begin
    read_value = '0;
    unique case (kind)
      R_ID: read_value = ID_VALUE;
      R_BUILD_PORTS:
      read_value = {8'd0, 8'(CFG.traffic_classes), 8'(CFG.latency_classes), 8'(CFG.ports)};
      R_BUILD_LINE_RATE: read_value = 32'(CFG.line_rate_mbps);
      R_BUILD_STREAMS: read_value = 32'(CFG.streams);
      R_BUILD_METERS: read_value = 32'(CFG.meters);
      R_BUILD_DESCRIPTORS: read_value = 32'(CFG.descriptors);
      R_SCRATCH: read_value = scratch;
      R_CONTROL: read_value = 32'(intake_enable);
      R_PRESCALE: read_value = 32'(prescale);
      R_TAG_ETHERTYPE: read_value = 32'(tag_ethertype);
      R_MAX_FRAME: read_value = 32'(max_frame);
      R_TIME_LOAD_VALUE: read_value = time_load_value;
      R_STATUS: read_value = 32'({idle, active_bank, status.swap_pending, status.init_done});
      R_NOW: read_value = status.now;
      R_CAPTURE_LOCAL: read_value = status.capture_local;
      R_CAPTURE_SYNC_LOW: read_value = status.capture_sync[31:0];
      R_CAPTURE_SYNC_HIGH: read_value = status.capture_sync[63:32];
      R_CAPTURE_SYNC_VALID: read_value = 32'(status.capture_sync_valid);
      R_FREE_COUNT: read_value = 32'(status.free_count);
      R_HOLD_STATUS: read_value = 32'(status.hold_request[CFG.ports-1:0]);
      R_IRQ_STATUS: read_value = 32'(irq_status);
      R_IRQ_ENABLE: read_value = 32'(irq_enable);
      R_IRQ_DROP_SELECT: read_value = 32'(drop_select);
      R_TBL_SELECT: read_value = 32'(tbl_select);
      R_TBL_INDEX: read_value = 32'(tbl_index);
      R_TBL_DATA: read_value = tbl_data[index[1:0]];
      R_TBL_STATUS: read_value = 32'(tbl_req.valid);
      R_DROP_COUNT: read_value = drop_count[index];
      R_FCS_ERROR_COUNT: read_value = fcs_count[index[PORT_IDX_W-1:0]];
      R_READ_ERROR_COUNT: read_value = read_count[index[PORT_IDX_W-1:0]];
      R_LENGTH_ERROR_COUNT: read_value = length_count[index[PORT_IDX_W-1:0]];
      R_PORT_EDIT_MODE: read_value = 32'(port_cfg[index].edit_mode);
      R_PORT_PCP_TC_MAP: read_value = 32'(port_cfg[index].pcp_tc_map);
      R_PORT_LC_TC_MAP: read_value = 32'(port_cfg[index].lc_tc_map);
      R_PORT_TC_SHAPED: read_value = 32'(port_cfg[index].tc_shaped);
      R_PORT_BYTE_LIMIT: read_value = 32'(port_cfg[index].byte_limit);
      R_PORT_TICKS_PER_BYTE: read_value = 32'(port_cfg[index].ticks_per_byte);
      R_PORT_HOLDOVER: read_value = 32'(port_cfg[index].holdover);
      R_CLASS_MIN: read_value = 32'(buffer_bank[shadow].class_min[index[2:0]]);
      R_PORT_MIN: read_value = 32'(buffer_bank[shadow].port_min[index]);
      R_ALPHA: read_value = buffer_bank[shadow].alpha;
      R_MARKED_ALPHA: read_value = buffer_bank[shadow].marked_alpha;
      default: read_value = '0;
    endcase
  end

  // Response held for the APB side. No reset, so an acknowledge that is
  // still seen across a core reset returns the response of that access.
  always_ff @(posedge clk) begin
    if (fire) begin
      rsp_err   <= error;
      rsp_rdata <= (error || cmd_write) ? '0 : read_value;
    end
  end

  // ===========================================================================
  // Global registers and commands
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch         <= '0;
      intake_enable   <= 1'b1;
      prescale        <= 16'd1;
      tag_ethertype   <= TAG_ETHERTYPE_RESET;
      max_frame       <= len_t'(1522);
      time_load_value <= '0;
      irq_enable      <= '0;
      drop_select     <= DROP_SELECT_RESET;
      active_bank     <= 1'b0;
      ctl             <= '0;
    end else begin
      ctl.time_load <= 1'b0;
      ctl.capture   <= 1'b0;
      ctl.swap      <= 1'b0;

      if (apply) begin
        unique case (kind)
          R_SCRATCH:         scratch <= cmd_wdata;
          R_CONTROL:         intake_enable <= cmd_wdata[0];
          R_PRESCALE:        prescale <= cmd_wdata[15:0];
          R_TAG_ETHERTYPE:   tag_ethertype <= cmd_wdata[15:0];
          R_MAX_FRAME:       max_frame <= cmd_wdata[LEN_W-1:0];
          R_TIME_LOAD_VALUE: time_load_value <= cmd_wdata;
          R_IRQ_ENABLE:      irq_enable <= cmd_wdata[IRQ_BITS-1:0];
          R_IRQ_DROP_SELECT: drop_select <= cmd_wdata[NUM_DROP_REASONS-1:0];
          R_COMMAND: begin
            ctl.time_load <= cmd_wdata[CMD_TIME_LOAD];
            ctl.capture   <= cmd_wdata[CMD_CAPTURE];
            ctl.swap      <= cmd_wdata[CMD_SWAP];
            if (cmd_wdata[CMD_SWAP]) begin
              active_bank <= !active_bank;
            end
          end
          default:           ;
        endcase
      end

      ctl.time_value <= time_load_value;
    end
  end

  // ===========================================================================
  // Port configuration and buffer thresholds
  // ===========================================================================

  for (genvar port = 0; port < MAX_PORTS; port++) begin : g_port_cfg
    logic hit;

    assign hit = apply && index == 4'(port) && port < CFG.ports;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_cfg[port] <= PORT_RESET;
      end else if (hit) begin
        unique case (kind)
          R_PORT_EDIT_MODE:      port_cfg[port].edit_mode <= cmd_wdata[1:0];
          R_PORT_PCP_TC_MAP:     port_cfg[port].pcp_tc_map <= cmd_wdata[NUM_TC*TC_W-1:0];
          R_PORT_LC_TC_MAP:      port_cfg[port].lc_tc_map <= cmd_wdata[NUM_LC*TC_W-1:0];
          R_PORT_TC_SHAPED:      port_cfg[port].tc_shaped <= cmd_wdata[NUM_TC-1:0];
          R_PORT_BYTE_LIMIT:     port_cfg[port].byte_limit <= cmd_wdata[LIMIT_W-1:0];
          R_PORT_TICKS_PER_BYTE: port_cfg[port].ticks_per_byte <= cmd_wdata[RATE_W-1:0];
          R_PORT_HOLDOVER:       port_cfg[port].holdover <= cmd_wdata[HOLDOVER_W-1:0];
          default:               ;
        endcase
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_buffer_bank
    logic hit;

    assign hit = apply && shadow == 1'(bank);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_bank[bank] <= BUFFER_RESET;
      end else if (hit) begin
        unique case (kind)
          R_CLASS_MIN:    buffer_bank[bank].class_min[index[2:0]] <= cmd_wdata[COUNT_W-1:0];
          R_PORT_MIN:     buffer_bank[bank].port_min[index] <= cmd_wdata[COUNT_W-1:0];
          R_ALPHA:        buffer_bank[bank].alpha <= cmd_wdata;
          R_MARKED_ALPHA: buffer_bank[bank].marked_alpha <= cmd_wdata;
          default:        ;
        endcase
      end
    end
  end

  always_comb begin
    csr               = '0;
    csr.intake_enable = intake_enable;
    csr.prescale      = prescale;
    csr.tag_ethertype = tag_ethertype;
    csr.max_frame     = max_frame;
    csr.active_bank   = active_bank;
    csr.port          = port_cfg;
    csr.buffer        = buffer_bank;
  end

  // ===========================================================================
  // Table window
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_select <= '0;
      tbl_index  <= '0;
      tbl_data   <= '0;
      tbl_req    <= '0;
    end else begin
      if (apply) begin
        unique case (kind)
          R_TBL_SELECT: tbl_select <= cmd_wdata[3:0];
          R_TBL_INDEX:  tbl_index <= cmd_wdata[TBL_INDEX_W-1:0];
          R_TBL_DATA:   tbl_data[index[1:0]] <= cmd_wdata;
          R_TBL_COMMAND: begin
            tbl_req.valid    <= 1'b1;
            tbl_req.write    <= cmd_wdata[0];
            tbl_req.table_id <= table_e'(tbl_select);
            tbl_req.bank     <= shadow;
            tbl_req.index    <= tbl_index;
            tbl_req.wdata    <= tbl_data;
          end
          default:      ;
        endcase
      end

      if (tbl_done) begin
        tbl_req.valid <= 1'b0;
        if (!tbl_req.write) begin
          tbl_data <= tbl_rsp.rdata;
        end
      end
    end
  end

  // ===========================================================================
  // Counters and interrupt
  // ===========================================================================

  assign counter_load = apply && kind inside {R_DROP_COUNT, R_FCS_ERROR_COUNT,
                                              R_READ_ERROR_COUNT, R_LENGTH_ERROR_COUNT};

  always_comb begin
    unique case (kind)
      R_FCS_ERROR_COUNT:    counter_group = GROUP_FCS;
      R_READ_ERROR_COUNT:   counter_group = GROUP_READ;
      R_LENGTH_ERROR_COUNT: counter_group = GROUP_LENGTH;
      default:              counter_group = GROUP_DROP;
    endcase
  end

  cht_regs_counters #(
      .CFG(CFG)
  ) u_counters (
      .clk           (clk),
      .rst_n         (rst_n),
      .status        (status),
      .load_valid    (counter_load),
      .load_group    (counter_group),
      .load_index    (index),
      .load_value    (cmd_wdata),
      .drop_event_q  (drop_event_q),
      .drop_reason_q (drop_reason_q),
      .fcs_error_q   (fcs_error_q),
      .read_error_q  (read_error_q),
      .length_error_q(length_error_q),
      .drop_count    (drop_count),
      .fcs_count     (fcs_count),
      .read_count    (read_count),
      .length_count  (length_count)
  );

  always_comb begin
    logic drop_selected;

    drop_selected = 32'(drop_reason_q) < NUM_DROP_REASONS &&
        drop_select[drop_reason_q[$clog2(NUM_DROP_REASONS)-1:0]];

    irq_set = '0;
    irq_set[IRQ_DROP] = drop_event_q && drop_selected;
    irq_set[IRQ_FCS_ERROR] = |fcs_error_q;
    irq_set[IRQ_READ_ERROR] = |read_error_q;
    irq_set[IRQ_LENGTH_ERROR] = |length_error_q;
    irq_set[IRQ_SWAP_DONE] = swap_pending_q && !status.swap_pending;
    irq_set[IRQ_TABLE_DONE] = tbl_done;

    irq_clear = (apply && kind == R_IRQ_STATUS) ? cmd_wdata[IRQ_BITS-1:0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status     <= '0;
      irq            <= 1'b0;
      swap_pending_q <= 1'b0;
    end else begin
      irq_status     <= (irq_status & ~irq_clear) | irq_set;
      irq            <= |(irq_status & irq_enable);
      swap_pending_q <= status.swap_pending;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int TBL_DONE_BOUND = 512;

  a_ack_only_in_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ack == (state == ST_ACK));

  a_tbl_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_req.valid && !tbl_rsp.done |=> tbl_req.valid && $stable(
      tbl_req
  ));

  a_tbl_done_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp.done |-> tbl_req.valid);

  a_tbl_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      tbl_req.valid
  ) |-> ##[0:TBL_DONE_BOUND] tbl_rsp.done);

  a_no_apply_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !status.init_done |-> !apply);

  a_pending_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.swap |-> status.swap_pending);

  a_swap_flips_bank :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.swap |-> active_bank != $past(
      active_bank
  ));
`endif

endmodule
