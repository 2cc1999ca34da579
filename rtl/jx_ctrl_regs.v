// ============================================================================
// jx_ctrl_regs.v : core-domain register file and access engine
// ============================================================================

`include "jx_defs.vh"
`include "jx_reg_defs.vh"

module jx_ctrl_regs (
    input wire clk,
    input wire rst,

    // Handshake from the APB domain
    input  wire        hs_req,
    input  wire [15:0] hs_addr,
    input  wire [31:0] hs_wdata,
    input  wire        hs_write,
    output wire        hs_ack,
    output wire [31:0] hs_rdata,
    output wire        hs_err,
    output wire        hs_core_reset,
    input  wire        hs_reset_seen,

    // Per-port configuration
    output wire [`JX_NUM_PORTS-1:0] cfg_port_enable,
    output wire [`JX_NUM_PORTS*8-1:0] cfg_class_map,
    output wire [`JX_NUM_PORTS*8-1:0] cfg_port_limit,
    output wire [`JX_NUM_PORTS*16-1:0] cfg_class_limit,
    output wire [`JX_NUM_PORTS*16-1:0] cfg_xoff_on,
    output wire [`JX_NUM_PORTS*16-1:0] cfg_xoff_off,
    output wire [`JX_NUM_PORTS*8-1:0] cfg_eg_weight,
    output wire [`JX_NUM_PORTS-1:0] cfg_credit_load,
    output wire [`JX_NUM_PORTS*16-1:0] cfg_credit_value,

    // Global configuration
    output wire        cfg_age_enable,
    output wire [11:0] cfg_age_limit,
    output wire [11:0] cfg_hold_limit,
    output wire [ 2:0] cfg_cong_shift,
    output wire [13:0] cfg_out_class_limit,
    output wire [15:0] cfg_loss_timeout,
    output wire        cfg_lock_req,
    output wire        cfg_auto_realign,
    output wire [ 3:0] cfg_realign_count,

    // Group table access
    output wire                     gt_req,
    output wire                     gt_write,
    output wire                     gt_active,
    output wire [  `JX_GROUP_W-1:0] gt_group,
    output wire [`JX_NUM_PORTS-1:0] gt_wdata,
    input  wire                     gt_ack,
    input  wire                     gt_err,
    input  wire [`JX_NUM_PORTS-1:0] gt_rdata,
    output wire                     gt_commit,
    input  wire                     gt_commit_busy,
    input  wire                     gt_init_busy,

    // ECC error injection
    output wire                                       inj_gt_arm,
    output wire [`JX_NUM_PORTS*`JX_INJ_IB_ARRAYS-1:0] inj_ib_arm,
    output wire [`JX_NUM_PORTS*`JX_INJ_MB_ARRAYS-1:0] inj_mb_arm,
    output wire [  `JX_NUM_PORTS*`JX_INJ_OB_ARMS-1:0] inj_ob_arm,
    output wire [              `JX_INJ_PATTERN_W-1:0] inj_pattern,

    // Status inputs
    input wire [`JX_NUM_PORTS*2-1:0] xoff,
    input wire                       slot_locked,

    // Counters, log and interrupt causes
    input  wire [`JX_NUM_PORTS*`JX_PORT_CNTS*`JX_CNT_W-1:0] cnt_port,
    input  wire [            `JX_GLOBAL_CNTS*`JX_CNT_W-1:0] cnt_global,
    input  wire [                                     31:0] ecc_log,
    input  wire [                                      9:0] int_cause,
    output wire                                             irq
);

  localparam integer P = `JX_NUM_PORTS;
  localparam integer PW = (P > 1) ? $clog2(P) : 1;
  localparam integer DATA_W = 32;
  localparam integer GROUP_W = `JX_GROUP_W;
  localparam integer GLOBAL_REGS = 17;
  localparam integer PORT_REGS = 16;
  localparam integer CNT_W = `JX_CNT_W;
  localparam integer PORT_CNTS = `JX_PORT_CNTS;
  localparam integer GLOBAL_CNTS = `JX_GLOBAL_CNTS;
  localparam integer CAUSES = 10;
  localparam integer COMMIT_WAIT_W = 6;
  localparam integer RESET_TAIL = 2;

  // Identification
  localparam [DATA_W-1:0] ID_VALUE = 32'h4A58_0100 + P;

  // Global register index (address / 4)
  localparam integer G_ID = 0;
  localparam integer G_CTRL = 1;
  localparam integer G_AGE = 2;
  localparam integer G_OUT_LIMIT = 3;
  localparam integer G_LOSS_TIMEOUT = 4;
  localparam integer G_SLOT_CTRL = 5;
  localparam integer G_STATUS = 6;
  localparam integer G_GT_COMMIT = 7;
  localparam integer G_INT_STATUS = 8;
  localparam integer G_INT_ENABLE = 9;
  localparam integer G_ECC_LOG = 10;
  localparam integer G_ECC_INJECT = 11;
  localparam integer G_CNT_FIRST = 12;

  // Per-port register index (offset / 4)
  localparam integer R_PORT_CFG = 0;
  localparam integer R_PORT_LIMIT = 1;
  localparam integer R_XOFF_THRESH = 2;
  localparam integer R_EG_WEIGHT = 3;
  localparam integer R_EG_CREDIT = 4;
  localparam integer R_PORT_STATUS = 5;
  localparam integer R_UNMAPPED_FIRST = 6;
  localparam integer R_CNT_FIRST = 8;

  // Address map
  localparam integer ADDR_W = 16;
  localparam integer WORD_LSB = 2;
  localparam integer GLOBAL_INDEX_W = 6;
  localparam integer GLOBAL_PAGE_LSB = 8;
  localparam integer PORT_OFFSET_W = 4;
  localparam integer PORT_BLOCK_LSB = 6;
  localparam integer PORT_BLOCK_BYTES = 64;
  localparam integer PORT_BASE = 256;
  localparam integer WINDOW_LSB = 14;
  localparam [5:0] PORT_BLOCK_FIRST = 6'd4;
  localparam integer PORT_END_INT = PORT_BASE + PORT_BLOCK_BYTES * P;
  localparam [ADDR_W-1:0] PORT_START = PORT_BASE[ADDR_W-1:0];
  localparam [ADDR_W-1:0] PORT_END = PORT_END_INT[ADDR_W-1:0];
  localparam [1:0] WIN_SHADOW = 2'b01;
  localparam [1:0] WIN_ACTIVE = 2'b10;

  // ECC injection target ids
  localparam integer TGT_PORT_W = 4;
  localparam [3:0] TGT_GT = 4'h0;
  localparam [3:0] TGT_IB = 4'h1;
  localparam [3:0] TGT_MB = 4'h2;
  localparam [3:0] TGT_OB = 4'h3;

  // ECC_INJECT fields
  localparam integer INJ_DOUBLE_BIT = 8;
  localparam integer INJ_ARRAY_LSB = 9;
  localparam integer INJ_PATTERN_LSB = 16;
  localparam integer IB_ARRAYS = `JX_INJ_IB_ARRAYS;
  localparam integer MB_ARRAYS = `JX_INJ_MB_ARRAYS;
  localparam integer OB_ARMS = `JX_INJ_OB_ARMS;
  localparam integer PAT_W = `JX_INJ_PATTERN_W;
  localparam [`JX_INJ_ARRAY_W-1:0] ARRAY_DATA = `JX_INJ_DATA;
  localparam [`JX_INJ_ARRAY_W-1:0] ARRAYS_IB = `JX_INJ_IB_ARRAYS;
  localparam [`JX_INJ_ARRAY_W-1:0] ARRAYS_MB = `JX_INJ_MB_ARRAYS;
  localparam [`JX_INJ_ARRAY_W-1:0] ARRAYS_OB = `JX_INJ_OB_ARRAYS;
  localparam [`JX_INJ_ARRAY_W-1:0] ARRAY_DESC = `JX_INJ_DESC;
  localparam [`JX_INJ_ARRAY_W-1:0] ARRAY_LINK = `JX_INJ_LINK;
  localparam [`JX_INJ_ARRAY_W-1:0] ARRAY_FREE = `JX_INJ_FREE;
  // Array of each output buffer arm, arm 0 in the low bits
  localparam [OB_ARMS*`JX_INJ_ARRAY_W-1:0] OB_ARM_ARRAY = {ARRAY_FREE, ARRAY_LINK, ARRAY_DATA};
  localparam [PAT_W-1:0] PATTERN_SINGLE = 8'h01;
  localparam [PAT_W-1:0] PATTERN_DOUBLE = 8'h03;

  // Global register fields, bit or LSB and width
  localparam integer CTRL_AGE_ENABLE = 0;
  localparam integer CTRL_CONG_SHIFT = 4;
  localparam integer CONG_SHIFT_W = 3;
  localparam integer AGE_LIMIT = 0;
  localparam integer AGE_HOLD_LIMIT = 16;
  localparam integer AGE_W = 12;
  localparam integer OUT_LIMIT_HIGH = 0;
  localparam integer OUT_LIMIT_LOW = 8;
  localparam integer OUT_LIMIT_W = 7;
  localparam integer LOSS_TIMEOUT_W = 16;
  localparam integer SLOT_LOCK_REQ = 0;
  localparam integer SLOT_AUTO_REALIGN = 1;
  localparam integer SLOT_REALIGN_COUNT = 4;
  localparam integer REALIGN_COUNT_W = 4;
  localparam integer STATUS_LOCKED = 0;
  localparam integer STATUS_COMMIT_BUSY = 1;
  localparam integer STATUS_INIT_BUSY = 2;
  localparam integer STATUS_FATAL = 3;
  localparam integer GT_COMMIT_GO = 0;
  localparam integer INJ_TARGET_W = 8;

  // Per-port register fields
  localparam integer PORT_CFG_ENABLE = 0;
  localparam integer PORT_CFG_CLASS_MAP = 8;
  localparam integer CLASS_MAP_W = 8;
  localparam integer PORT_LIMIT_PORT = 0;
  localparam integer PORT_LIMIT_CLASS = 8;
  localparam integer LIMIT_W = 8;
  localparam integer CLASS_LIMIT_W = 2 * LIMIT_W;
  localparam integer XOFF_HIGH_ON = 0;
  localparam integer XOFF_HIGH_OFF = 8;
  localparam integer XOFF_LOW_ON = 16;
  localparam integer XOFF_LOW_OFF = 24;
  localparam integer XOFF_W = 8;
  localparam integer EG_WEIGHT_W = 8;
  localparam integer EG_CREDIT_W = 16;
  localparam integer PORT_STATUS_XOFF_W = 2;

  // Reset values
  localparam [CONG_SHIFT_W-1:0] CONG_SHIFT_RESET = 3'd2;
  localparam [AGE_W-1:0] AGE_LIMIT_RESET = 12'd256;
  localparam [AGE_W-1:0] HOLD_LIMIT_RESET = 12'd64;
  localparam [OUT_LIMIT_W-1:0] OUT_LIMIT_RESET = 7'd126;
  localparam [LOSS_TIMEOUT_W-1:0] LOSS_TIMEOUT_RESET = 16'd4096;
  localparam [REALIGN_COUNT_W-1:0] REALIGN_COUNT_RESET = 4'd2;
  localparam [CLASS_MAP_W-1:0] CLASS_MAP_RESET = 8'h0F;
  localparam [LIMIT_W-1:0] LIMIT_RESET = 8'd128;
  localparam [XOFF_W-1:0] XOFF_ON_RESET = 8'd96;
  localparam [XOFF_W-1:0] XOFF_OFF_RESET = 8'd64;
  localparam [EG_WEIGHT_W-1:0] EG_WEIGHT_RESET = 8'd32;

  // Access engine states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_EXEC = 2'd1;
  localparam [1:0] ST_GT = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  // ==========================================================================
  // Request synchronizer
  // ==========================================================================
  wire req_seen;

  jx_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_req_sync (
      .clk     (clk),
      .rst     (rst),
      .async_in(hs_req),
      .sync_out(req_seen)
  );

  // ==========================================================================
  // Reset handshake
  // ==========================================================================
  // The reset state is held until the APB side has seen the reset with its
  // request down. The level sent there rises only after the echo of the
  // reset before has fallen, so that the core never leaves a reset on the
  // echo of an earlier one and takes a request launched in between.
  wire                  echo_seen;
  wire                  echo_done;
  reg                   level_reg;
  reg                   in_reset_reg;
  reg  [RESET_TAIL-1:0] reset_tail_reg;

  // No reset, so that the echo of a reset before is seen during rst
  jx_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_echo_sync (
      .clk     (clk),
      .rst     (1'b0),
      .async_in(hs_reset_seen),
      .sync_out(echo_seen)
  );

  // The reset state outlasts rst by two cycles, so that a long reset still
  // ends at the seventh clk edge at which rst_n is 1.
  always @(posedge clk) begin
    if (rst) reset_tail_reg <= {RESET_TAIL{1'b1}};
    else reset_tail_reg <= {reset_tail_reg[RESET_TAIL-2:0], 1'b0};
  end

  assign echo_done = level_reg && echo_seen && !rst && (reset_tail_reg == {RESET_TAIL{1'b0}});

  always @(posedge clk) begin
    if (rst) in_reset_reg <= 1'b1;
    else if (echo_done) in_reset_reg <= 1'b0;
  end

  // Follows the handshake alone and needs no reset value, because from
  // either start value it reaches the level that the echo asks for.
  always @(posedge clk) begin
    if (echo_done) level_reg <= 1'b0;
    else if ((rst || in_reset_reg) && !echo_seen) level_reg <= 1'b1;
  end

  // ==========================================================================
  // Address decode
  // ==========================================================================
  // The request fields are held by the APB domain from before the request
  // rises until after the acknowledge falls, so they are read directly.
  wire                         aligned;
  wire                         in_global;
  wire                         in_port;
  wire    [GLOBAL_INDEX_W-1:0] global_index;
  wire    [ PORT_OFFSET_W-1:0] port_offset;
  wire    [            PW-1:0] port_index;
  reg     [   GLOBAL_REGS-1:0] global_dec;
  reg     [             P-1:0] port_dec;
  reg     [     PORT_REGS-1:0] offset_dec;
  integer                      di;

  assign aligned = (hs_addr[WORD_LSB-1:0] == {WORD_LSB{1'b0}});
  assign in_global = aligned &&
      (hs_addr[ADDR_W-1:GLOBAL_PAGE_LSB] == {(ADDR_W - GLOBAL_PAGE_LSB) {1'b0}});
  assign in_port = aligned && (hs_addr >= PORT_START) && (hs_addr < PORT_END);
  assign global_index = hs_addr[WORD_LSB+:GLOBAL_INDEX_W];
  assign port_offset = hs_addr[WORD_LSB+:PORT_OFFSET_W];
  // Block 4 is port 0, wrapping inside the in_port range
  assign port_index = hs_addr[PORT_BLOCK_LSB+:PW] - PORT_BLOCK_FIRST[PW-1:0];

  always @(*) begin
    for (di = 0; di < GLOBAL_REGS; di = di + 1)
    global_dec[di] = in_global && (global_index == di[GLOBAL_INDEX_W-1:0]);
    for (di = 0; di < P; di = di + 1) port_dec[di] = in_port && (port_index == di[PW-1:0]);
    for (di = 0; di < PORT_REGS; di = di + 1)
    offset_dec[di] = in_port && (port_offset == di[PORT_OFFSET_W-1:0]);
  end

  // Refusals known from the request alone
  wire [   INJ_TARGET_W-1:0] req_target;
  wire [     TGT_PORT_W-1:0] req_port;
  wire [     TGT_PORT_W-1:0] req_unit;
  wire                       req_target_ok;
  wire                       shadow_hit;
  wire                       active_hit;
  reg                        static_err;

  wire [`JX_INJ_ARRAY_W-1:0] req_array;
  wire                       req_port_ok;

  assign req_target = hs_wdata[INJ_TARGET_W-1:0];
  assign req_port = req_target[TGT_PORT_W-1:0];
  assign req_unit = req_target[INJ_TARGET_W-1:TGT_PORT_W];
  assign req_array = hs_wdata[INJ_ARRAY_LSB+:`JX_INJ_ARRAY_W];
  assign req_port_ok = ({1'b0, req_port} < P[TGT_PORT_W:0]);
  assign req_target_ok =
      ((req_unit == TGT_GT) && (req_port == {TGT_PORT_W{1'b0}}) && (req_array == ARRAY_DATA)) ||
      (req_port_ok && (req_unit == TGT_IB) && (req_array < ARRAYS_IB)) ||
      (req_port_ok && (req_unit == TGT_MB) && (req_array < ARRAYS_MB)) ||
      (req_port_ok && (req_unit == TGT_OB) && (req_array < ARRAYS_OB) && (req_array != ARRAY_DESC));
  assign shadow_hit = aligned && (hs_addr[ADDR_W-1:WINDOW_LSB] == WIN_SHADOW);
  assign active_hit = aligned && (hs_addr[ADDR_W-1:WINDOW_LSB] == WIN_ACTIVE);

  always @(*) begin
    static_err = 1'b0;
    if (!(|global_dec) && !in_port && !shadow_hit && !active_hit) static_err = 1'b1;
    if (in_port && (|offset_dec[R_CNT_FIRST-1:R_UNMAPPED_FIRST])) static_err = 1'b1;
    if (hs_write) begin
      if (global_dec[G_ID] || global_dec[G_STATUS] || global_dec[G_ECC_LOG]) static_err = 1'b1;
      if (|global_dec[GLOBAL_REGS-1:G_CNT_FIRST]) static_err = 1'b1;
      if (global_dec[G_ECC_INJECT] && !req_target_ok) static_err = 1'b1;
      if (offset_dec[R_PORT_STATUS] || (|offset_dec[PORT_REGS-1:R_CNT_FIRST])) static_err = 1'b1;
      if (active_hit) static_err = 1'b1;
    end
  end

  // ==========================================================================
  // Access engine
  // ==========================================================================
  reg  [            1:0] state_reg;
  reg  [GLOBAL_REGS-1:0] global_sel_reg;
  reg  [          P-1:0] port_sel_reg;
  reg  [  PORT_REGS-1:0] offset_sel_reg;
  reg                    shadow_sel_reg;
  reg                    active_sel_reg;
  reg                    write_reg;
  reg  [     DATA_W-1:0] wdata_reg;
  reg  [    GROUP_W-1:0] group_reg;
  reg                    ack_reg;
  reg  [     DATA_W-1:0] rsp_rdata_reg;
  reg                    rsp_err_reg;
  reg                    gt_req_reg;
  reg                    gt_write_reg;
  reg                    gt_active_reg;
  reg                    static_err_reg;
  reg                    write_ok_reg;

  wire                   start;
  wire                   exec;
  wire                   do_write;
  wire                   gt_access;
  wire                   exec_err;
  reg  [     DATA_W-1:0] read_data;

  assign start = (state_reg == ST_IDLE) && req_seen && !ack_reg && !in_reset_reg;
  assign exec = (state_reg == ST_EXEC);
  assign do_write = exec && write_ok_reg;
  assign gt_access = shadow_sel_reg || (active_sel_reg && !write_reg);

  always @(posedge clk) begin
    if (rst) begin
      state_reg      <= ST_IDLE;
      global_sel_reg <= {GLOBAL_REGS{1'b0}};
      port_sel_reg   <= {P{1'b0}};
      offset_sel_reg <= {PORT_REGS{1'b0}};
      shadow_sel_reg <= 1'b0;
      active_sel_reg <= 1'b0;
      write_reg      <= 1'b0;
      wdata_reg      <= {DATA_W{1'b0}};
      group_reg      <= {GROUP_W{1'b0}};
      ack_reg        <= 1'b0;
      gt_req_reg     <= 1'b0;
      gt_write_reg   <= 1'b0;
      gt_active_reg  <= 1'b0;
      static_err_reg <= 1'b0;
      write_ok_reg   <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg      <= ST_EXEC;
            global_sel_reg <= global_dec;
            port_sel_reg   <= port_dec;
            offset_sel_reg <= offset_dec;
            shadow_sel_reg <= shadow_hit;
            active_sel_reg <= active_hit;
            static_err_reg <= static_err;
            write_ok_reg   <= hs_write && !static_err;
            write_reg      <= hs_write;
            wdata_reg      <= hs_wdata;
            group_reg      <= hs_addr[WORD_LSB+:GROUP_W];
          end
        end
        ST_EXEC: begin
          if (gt_access) begin
            state_reg     <= ST_GT;
            gt_req_reg    <= 1'b1;
            gt_write_reg  <= write_reg;
            gt_active_reg <= active_sel_reg;
          end else begin
            state_reg <= ST_DONE;
            ack_reg   <= 1'b1;
          end
        end
        ST_GT: begin
          if (gt_ack) begin
            state_reg  <= ST_DONE;
            gt_req_reg <= 1'b0;
            ack_reg    <= 1'b1;
          end
        end
        default: begin
          if (!req_seen) begin
            state_reg <= ST_IDLE;
            ack_reg   <= 1'b0;
          end
        end
      endcase
    end
  end

  // Response, loaded with the rise of the acknowledge
  wire              exec_done;
  wire              gt_done;
  wire              rsp_load;
  reg  [DATA_W-1:0] rsp_rdata_next;
  reg               rsp_err_next;

  assign exec_done = exec && !gt_access;
  assign gt_done   = (state_reg == ST_GT) && gt_ack;
  assign rsp_load  = !rst && (exec_done || gt_done);

  always @(*) begin
    if (gt_done) begin
      rsp_rdata_next = gt_write_reg ? {DATA_W{1'b0}} : {{(DATA_W - P) {1'b0}}, gt_rdata};
      rsp_err_next   = gt_err;
    end else begin
      rsp_rdata_next = (write_reg || exec_err) ? {DATA_W{1'b0}} : read_data;
      rsp_err_next   = exec_err;
    end
  end

  // Kept out of the core reset because the APB side can still take the
  // response after the reset has cleared hs_ack, and only after the rise of
  // hs_ack that loads it.
  always @(posedge clk) begin
    if (rsp_load) begin
      rsp_rdata_reg <= rsp_rdata_next;
      rsp_err_reg   <= rsp_err_next;
    end
  end

  // ==========================================================================
  // Global registers
  // ==========================================================================
  reg                        age_enable_reg;
  reg  [   CONG_SHIFT_W-1:0] cong_shift_reg;
  reg  [          AGE_W-1:0] age_limit_reg;
  reg  [          AGE_W-1:0] hold_limit_reg;
  reg  [    OUT_LIMIT_W-1:0] out_limit_high_reg;
  reg  [    OUT_LIMIT_W-1:0] out_limit_low_reg;
  reg  [ LOSS_TIMEOUT_W-1:0] loss_timeout_reg;
  reg                        lock_req_reg;
  reg                        auto_realign_reg;
  reg  [REALIGN_COUNT_W-1:0] realign_count_reg;
  reg  [         CAUSES-1:0] int_status_reg;
  reg  [         CAUSES-1:0] int_enable_reg;
  reg                        irq_reg;
  reg                        commit_reg;
  reg                        commit_wait_reg;
  reg  [  COMMIT_WAIT_W-1:0] commit_timer_reg;

  wire [   INJ_TARGET_W-1:0] inject_target;
  wire [     TGT_PORT_W-1:0] inject_port;
  wire [     TGT_PORT_W-1:0] inject_unit;
  wire                       commit_busy;
  wire                       commit_refused;

  assign inject_target = wdata_reg[INJ_TARGET_W-1:0];
  assign inject_port = inject_target[TGT_PORT_W-1:0];
  assign inject_unit = inject_target[INJ_TARGET_W-1:TGT_PORT_W];
  assign commit_busy = gt_commit_busy || gt_init_busy || commit_wait_reg;

  // A commit while the group table is busy is the only refusal that
  // depends on state
  assign commit_refused = global_sel_reg[G_GT_COMMIT] && write_reg && wdata_reg[GT_COMMIT_GO] &&
      commit_busy;
  assign exec_err = static_err_reg || commit_refused;

  always @(posedge clk) begin
    if (rst) begin
      age_enable_reg     <= 1'b0;
      cong_shift_reg     <= CONG_SHIFT_RESET;
      age_limit_reg      <= AGE_LIMIT_RESET;
      hold_limit_reg     <= HOLD_LIMIT_RESET;
      out_limit_high_reg <= OUT_LIMIT_RESET;
      out_limit_low_reg  <= OUT_LIMIT_RESET;
      loss_timeout_reg   <= LOSS_TIMEOUT_RESET;
      auto_realign_reg   <= 1'b0;
      realign_count_reg  <= REALIGN_COUNT_RESET;
      int_enable_reg     <= {CAUSES{1'b0}};
    end else if (do_write) begin
      if (global_sel_reg[G_CTRL]) begin
        age_enable_reg <= wdata_reg[CTRL_AGE_ENABLE];
        cong_shift_reg <= wdata_reg[CTRL_CONG_SHIFT+:CONG_SHIFT_W];
      end
      if (global_sel_reg[G_AGE]) begin
        age_limit_reg  <= wdata_reg[AGE_LIMIT+:AGE_W];
        hold_limit_reg <= wdata_reg[AGE_HOLD_LIMIT+:AGE_W];
      end
      if (global_sel_reg[G_OUT_LIMIT]) begin
        out_limit_high_reg <= wdata_reg[OUT_LIMIT_HIGH+:OUT_LIMIT_W];
        out_limit_low_reg  <= wdata_reg[OUT_LIMIT_LOW+:OUT_LIMIT_W];
      end
      if (global_sel_reg[G_LOSS_TIMEOUT]) loss_timeout_reg <= wdata_reg[LOSS_TIMEOUT_W-1:0];
      if (global_sel_reg[G_SLOT_CTRL]) begin
        auto_realign_reg  <= wdata_reg[SLOT_AUTO_REALIGN];
        realign_count_reg <= wdata_reg[SLOT_REALIGN_COUNT+:REALIGN_COUNT_W];
      end
      if (global_sel_reg[G_INT_ENABLE]) int_enable_reg <= wdata_reg[CAUSES-1:0];
    end
  end

  // Pulses
  always @(posedge clk) begin
    if (rst) begin
      lock_req_reg <= 1'b0;
      commit_reg   <= 1'b0;
    end else begin
      lock_req_reg <= do_write && global_sel_reg[G_SLOT_CTRL] && wdata_reg[SLOT_LOCK_REQ];
      commit_reg <= do_write && global_sel_reg[G_GT_COMMIT] && wdata_reg[GT_COMMIT_GO] &&
          !commit_busy;
    end
  end

  // A commit counts as busy until the group table raises its own busy flag,
  // so that a second commit cannot slip in before the bank swap. The timer
  // only bounds the wait and is longer than a stretched SC.
  always @(posedge clk) begin
    if (rst) begin
      commit_wait_reg  <= 1'b0;
      commit_timer_reg <= {COMMIT_WAIT_W{1'b0}};
    end else if (commit_reg) begin
      commit_wait_reg  <= 1'b1;
      commit_timer_reg <= {COMMIT_WAIT_W{1'b1}};
    end else if (commit_wait_reg) begin
      if (gt_commit_busy || (commit_timer_reg == {COMMIT_WAIT_W{1'b0}})) commit_wait_reg <= 1'b0;
      commit_timer_reg <= commit_timer_reg - 1'b1;
    end
  end

  // Interrupts, a new cause wins over a clear in the same cycle
  wire [CAUSES-1:0] int_clear;

  assign int_clear = (do_write && global_sel_reg[G_INT_STATUS]) ?
      wdata_reg[CAUSES-1:0] : {CAUSES{1'b0}};

  // A fatal event stays recorded until the core reset, whatever software
  // clears in INT_STATUS and whatever the log takes later
  localparam integer CAUSE_FATAL = 2;
  reg fatal_seen_reg;

  always @(posedge clk) begin
    if (rst) begin
      int_status_reg <= {CAUSES{1'b0}};
      irq_reg        <= 1'b0;
      fatal_seen_reg <= 1'b0;
    end else begin
      int_status_reg <= (int_status_reg & ~int_clear) | int_cause;
      irq_reg        <= |(int_status_reg & int_enable_reg);
      if (int_cause[CAUSE_FATAL]) fatal_seen_reg <= 1'b1;
    end
  end

  // ==========================================================================
  // ECC injection
  // ==========================================================================
  // One pattern serves every armed array. A later write replaces it for the
  // arms that have not fired yet.
  reg                           inj_gt_arm_reg;
  reg     [    P*IB_ARRAYS-1:0] inj_ib_arm_reg;
  reg     [    P*MB_ARRAYS-1:0] inj_mb_arm_reg;
  reg     [      P*OB_ARMS-1:0] inj_ob_arm_reg;
  reg     [          PAT_W-1:0] inj_pattern_reg;
  reg     [    P*IB_ARRAYS-1:0] inj_ib_sel;
  reg     [    P*MB_ARRAYS-1:0] inj_mb_sel;
  reg     [      P*OB_ARMS-1:0] inj_ob_sel;
  reg     [              P-1:0] inj_port;
  wire                          inject;
  wire    [`JX_INJ_ARRAY_W-1:0] inject_array;
  wire    [          PAT_W-1:0] inject_field;
  integer                       ii;
  integer                       ia;

  assign inject       = do_write && global_sel_reg[G_ECC_INJECT];
  assign inject_array = wdata_reg[INJ_ARRAY_LSB+:`JX_INJ_ARRAY_W];
  assign inject_field = wdata_reg[INJ_PATTERN_LSB+:PAT_W];

  always @(*) begin
    for (ii = 0; ii < P; ii = ii + 1) begin
      inj_port[ii] = (inject_port == ii[TGT_PORT_W-1:0]);
      for (ia = 0; ia < IB_ARRAYS; ia = ia + 1)
      inj_ib_sel[ii*IB_ARRAYS+ia] = inj_port[ii] && (inject_array == ia[`JX_INJ_ARRAY_W-1:0]);
      for (ia = 0; ia < MB_ARRAYS; ia = ia + 1)
      inj_mb_sel[ii*MB_ARRAYS+ia] = inj_port[ii] && (inject_array == ia[`JX_INJ_ARRAY_W-1:0]);
      for (ia = 0; ia < OB_ARMS; ia = ia + 1)
      inj_ob_sel[ii*OB_ARMS+ia] = inj_port[ii] &&
          (inject_array == OB_ARM_ARRAY[ia*`JX_INJ_ARRAY_W+:`JX_INJ_ARRAY_W]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      inj_gt_arm_reg  <= 1'b0;
      inj_ib_arm_reg  <= {(P * IB_ARRAYS) {1'b0}};
      inj_mb_arm_reg  <= {(P * MB_ARRAYS) {1'b0}};
      inj_ob_arm_reg  <= {(P * OB_ARMS) {1'b0}};
      inj_pattern_reg <= PATTERN_SINGLE;
    end else begin
      inj_gt_arm_reg <= inject && (inject_unit == TGT_GT);
      inj_ib_arm_reg <= (inject && (inject_unit == TGT_IB)) ? inj_ib_sel : {(P * IB_ARRAYS) {1'b0}};
      inj_mb_arm_reg <= (inject && (inject_unit == TGT_MB)) ? inj_mb_sel : {(P * MB_ARRAYS) {1'b0}};
      inj_ob_arm_reg <= (inject && (inject_unit == TGT_OB)) ? inj_ob_sel : {(P * OB_ARMS) {1'b0}};
      if (inject) begin
        if (inject_field != {PAT_W{1'b0}}) inj_pattern_reg <= inject_field;
        else if (wdata_reg[INJ_DOUBLE_BIT]) inj_pattern_reg <= PATTERN_DOUBLE;
        else inj_pattern_reg <= PATTERN_SINGLE;
      end
    end
  end

  // ==========================================================================
  // Per-port registers
  // ==========================================================================
  reg [              P-1:0] port_enable_reg;
  reg [  P*CLASS_MAP_W-1:0] class_map_reg;
  reg [      P*LIMIT_W-1:0] port_limit_reg;
  reg [P*CLASS_LIMIT_W-1:0] class_limit_reg;
  reg [       P*DATA_W-1:0] xoff_thresh_reg;
  reg [  P*EG_WEIGHT_W-1:0] eg_weight_reg;
  reg [              P-1:0] credit_load_reg;
  reg [  P*EG_CREDIT_W-1:0] credit_value_reg;
  reg [         DATA_W-1:0] port_read;

  genvar gp;
  generate
    for (gp = 0; gp < P; gp = gp + 1) begin : g_port
      wire port_write;

      assign port_write = do_write && port_sel_reg[gp];

      always @(posedge clk) begin
        if (rst) begin
          port_enable_reg[gp] <= 1'b1;
          class_map_reg[gp*CLASS_MAP_W+:CLASS_MAP_W] <= CLASS_MAP_RESET;
          port_limit_reg[gp*LIMIT_W+:LIMIT_W] <= LIMIT_RESET;
          class_limit_reg[gp*CLASS_LIMIT_W+:CLASS_LIMIT_W] <= {LIMIT_RESET, LIMIT_RESET};
          xoff_thresh_reg[gp*DATA_W+:DATA_W] <= {
            XOFF_OFF_RESET, XOFF_ON_RESET, XOFF_OFF_RESET, XOFF_ON_RESET
          };
          eg_weight_reg[gp*EG_WEIGHT_W+:EG_WEIGHT_W] <= EG_WEIGHT_RESET;
          credit_load_reg[gp] <= 1'b0;
          credit_value_reg[gp*EG_CREDIT_W+:EG_CREDIT_W] <= {EG_CREDIT_W{1'b0}};
        end else begin
          credit_load_reg[gp] <= port_write && offset_sel_reg[R_EG_CREDIT];
          if (port_write && offset_sel_reg[R_PORT_CFG]) begin
            port_enable_reg[gp] <= wdata_reg[PORT_CFG_ENABLE];
            class_map_reg[gp*CLASS_MAP_W+:CLASS_MAP_W] <= wdata_reg[PORT_CFG_CLASS_MAP+:CLASS_MAP_W];
          end
          if (port_write && offset_sel_reg[R_PORT_LIMIT]) begin
            port_limit_reg[gp*LIMIT_W+:LIMIT_W] <= wdata_reg[PORT_LIMIT_PORT+:LIMIT_W];
            class_limit_reg[gp*CLASS_LIMIT_W+:CLASS_LIMIT_W] <=
                wdata_reg[PORT_LIMIT_CLASS+:CLASS_LIMIT_W];
          end
          if (port_write && offset_sel_reg[R_XOFF_THRESH])
            xoff_thresh_reg[gp*DATA_W+:DATA_W] <= wdata_reg;
          if (port_write && offset_sel_reg[R_EG_WEIGHT])
            eg_weight_reg[gp*EG_WEIGHT_W+:EG_WEIGHT_W] <= wdata_reg[EG_WEIGHT_W-1:0];
          if (port_write && offset_sel_reg[R_EG_CREDIT])
            credit_value_reg[gp*EG_CREDIT_W+:EG_CREDIT_W] <= wdata_reg[EG_CREDIT_W-1:0];
        end
      end

      // Configuration fields
      assign cfg_xoff_on[gp*2*XOFF_W+:2*XOFF_W] = {
        xoff_thresh_reg[gp*DATA_W+XOFF_LOW_ON+:XOFF_W],
        xoff_thresh_reg[gp*DATA_W+XOFF_HIGH_ON+:XOFF_W]
      };
      assign cfg_xoff_off[gp*2*XOFF_W+:2*XOFF_W] = {
        xoff_thresh_reg[gp*DATA_W+XOFF_LOW_OFF+:XOFF_W],
        xoff_thresh_reg[gp*DATA_W+XOFF_HIGH_OFF+:XOFF_W]
      };
    end
  endgenerate

  // ==========================================================================
  // Read data
  // ==========================================================================
  // One-hot selects make both muxes a flat AND-OR.
  reg     [DATA_W-1:0] port_word        [0:PORT_REGS-1];
  reg     [DATA_W-1:0] cfg_word;
  reg     [DATA_W-1:0] limit_word;
  reg     [DATA_W-1:0] weight_word;
  reg     [DATA_W-1:0] port_status_word;
  reg     [DATA_W-1:0] ctrl_word;
  reg     [DATA_W-1:0] age_word;
  reg     [DATA_W-1:0] out_limit_word;
  reg     [DATA_W-1:0] loss_word;
  reg     [DATA_W-1:0] slot_word;
  reg     [DATA_W-1:0] status_word;
  reg     [DATA_W-1:0] cause_word;
  reg     [DATA_W-1:0] enable_word;
  reg     [DATA_W-1:0] global_read;
  integer              rp;
  integer              rk;

  always @(*) begin
    port_read = {DATA_W{1'b0}};
    for (rp = 0; rp < P; rp = rp + 1) begin
      cfg_word = {DATA_W{1'b0}};
      cfg_word[PORT_CFG_ENABLE] = port_enable_reg[rp];
      cfg_word[PORT_CFG_CLASS_MAP+:CLASS_MAP_W] = class_map_reg[rp*CLASS_MAP_W+:CLASS_MAP_W];
      limit_word = {DATA_W{1'b0}};
      limit_word[PORT_LIMIT_PORT+:LIMIT_W] = port_limit_reg[rp*LIMIT_W+:LIMIT_W];
      limit_word[PORT_LIMIT_CLASS+:CLASS_LIMIT_W] = class_limit_reg[rp*CLASS_LIMIT_W+:CLASS_LIMIT_W];
      weight_word = {DATA_W{1'b0}};
      weight_word[EG_WEIGHT_W-1:0] = eg_weight_reg[rp*EG_WEIGHT_W+:EG_WEIGHT_W];
      port_status_word = {DATA_W{1'b0}};
      port_status_word[PORT_STATUS_XOFF_W-1:0] = xoff[rp*PORT_STATUS_XOFF_W+:PORT_STATUS_XOFF_W];

      for (rk = 0; rk < PORT_REGS; rk = rk + 1) port_word[rk] = {DATA_W{1'b0}};
      port_word[R_PORT_CFG]    = cfg_word;
      port_word[R_PORT_LIMIT]  = limit_word;
      port_word[R_XOFF_THRESH] = xoff_thresh_reg[rp*DATA_W+:DATA_W];
      port_word[R_EG_WEIGHT]   = weight_word;
      port_word[R_PORT_STATUS] = port_status_word;
      for (rk = 0; rk < PORT_CNTS; rk = rk + 1)
      port_word[R_CNT_FIRST+rk] = cnt_port[(rp*PORT_CNTS+rk)*CNT_W+:CNT_W];
      for (rk = 0; rk < PORT_REGS; rk = rk + 1)
      port_read = port_read | ({DATA_W{port_sel_reg[rp] && offset_sel_reg[rk]}} & port_word[rk]);
    end
  end

  always @(*) begin
    ctrl_word = {DATA_W{1'b0}};
    ctrl_word[CTRL_AGE_ENABLE] = age_enable_reg;
    ctrl_word[CTRL_CONG_SHIFT+:CONG_SHIFT_W] = cong_shift_reg;
    age_word = {DATA_W{1'b0}};
    age_word[AGE_LIMIT+:AGE_W] = age_limit_reg;
    age_word[AGE_HOLD_LIMIT+:AGE_W] = hold_limit_reg;
    out_limit_word = {DATA_W{1'b0}};
    out_limit_word[OUT_LIMIT_HIGH+:OUT_LIMIT_W] = out_limit_high_reg;
    out_limit_word[OUT_LIMIT_LOW+:OUT_LIMIT_W] = out_limit_low_reg;
    loss_word = {DATA_W{1'b0}};
    loss_word[LOSS_TIMEOUT_W-1:0] = loss_timeout_reg;
    slot_word = {DATA_W{1'b0}};
    slot_word[SLOT_AUTO_REALIGN] = auto_realign_reg;
    slot_word[SLOT_REALIGN_COUNT+:REALIGN_COUNT_W] = realign_count_reg;
    status_word = {DATA_W{1'b0}};
    status_word[STATUS_LOCKED] = slot_locked;
    status_word[STATUS_COMMIT_BUSY] = gt_commit_busy || commit_wait_reg;
    status_word[STATUS_INIT_BUSY] = gt_init_busy;
    status_word[STATUS_FATAL] = fatal_seen_reg;
    cause_word = {DATA_W{1'b0}};
    cause_word[CAUSES-1:0] = int_status_reg;
    enable_word = {DATA_W{1'b0}};
    enable_word[CAUSES-1:0] = int_enable_reg;

    global_read = {DATA_W{1'b0}};
    if (global_sel_reg[G_ID]) global_read = global_read | ID_VALUE;
    if (global_sel_reg[G_CTRL]) global_read = global_read | ctrl_word;
    if (global_sel_reg[G_AGE]) global_read = global_read | age_word;
    if (global_sel_reg[G_OUT_LIMIT]) global_read = global_read | out_limit_word;
    if (global_sel_reg[G_LOSS_TIMEOUT]) global_read = global_read | loss_word;
    if (global_sel_reg[G_SLOT_CTRL]) global_read = global_read | slot_word;
    if (global_sel_reg[G_STATUS]) global_read = global_read | status_word;
    if (global_sel_reg[G_INT_STATUS]) global_read = global_read | cause_word;
    if (global_sel_reg[G_INT_ENABLE]) global_read = global_read | enable_word;
    if (global_sel_reg[G_ECC_LOG]) global_read = global_read | ecc_log;
    for (rk = 0; rk < GLOBAL_CNTS; rk = rk + 1)
    if (global_sel_reg[G_CNT_FIRST+rk]) global_read = global_read | cnt_global[rk*CNT_W+:CNT_W];
    read_data = global_read | port_read;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign hs_ack              = ack_reg;
  assign hs_rdata            = rsp_rdata_reg;
  assign hs_err              = rsp_err_reg;
  assign hs_core_reset       = level_reg;
  assign irq                 = irq_reg;

  assign cfg_port_enable     = port_enable_reg;
  assign cfg_class_map       = class_map_reg;
  assign cfg_port_limit      = port_limit_reg;
  assign cfg_class_limit     = class_limit_reg;
  assign cfg_eg_weight       = eg_weight_reg;
  assign cfg_credit_load     = credit_load_reg;
  assign cfg_credit_value    = credit_value_reg;

  assign cfg_age_enable      = age_enable_reg;
  assign cfg_age_limit       = age_limit_reg;
  assign cfg_hold_limit      = hold_limit_reg;
  assign cfg_cong_shift      = cong_shift_reg;
  assign cfg_out_class_limit = {out_limit_low_reg, out_limit_high_reg};
  assign cfg_loss_timeout    = loss_timeout_reg;
  assign cfg_lock_req        = lock_req_reg;
  assign cfg_auto_realign    = auto_realign_reg;
  assign cfg_realign_count   = realign_count_reg;

  assign gt_req              = gt_req_reg;
  assign gt_write            = gt_write_reg;
  assign gt_active           = gt_active_reg;
  assign gt_group            = group_reg;
  assign gt_wdata            = wdata_reg[P-1:0];
  assign gt_commit           = commit_reg;

  assign inj_gt_arm          = inj_gt_arm_reg;
  assign inj_ib_arm          = inj_ib_arm_reg;
  assign inj_mb_arm          = inj_mb_arm_reg;
  assign inj_ob_arm          = inj_ob_arm_reg;
  assign inj_pattern         = inj_pattern_reg;

endmodule
