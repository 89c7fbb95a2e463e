// Register window of the loop engine: loop profiles and lock settings.
module mls_loop_regs
  import mls_pkg::*;
  import mls_loop_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  reg_req_t                       i_reg_req,
    output reg_rsp_t                       o_reg_rsp,
    input  logic          [          31:0] i_event_drops,
    input  logic          [          31:0] i_cmd_drops,
    input  logic          [          31:0] i_reruns,
    output loop_profile_t                  o_profile       [PROFILES],
    output lock_cfg_t                      o_lock_cfg,
    output recover_cfg_t                   o_recover_cfg,
    output logic          [MISMATCH_W-1:0] o_sync_mismatch,
    output logic          [ RECOVER_W-1:0] o_handover_retry,
    output logic signed   [          15:0] o_cn0_offset_e1
);

  // OFFSETS
  localparam logic [7:0] PROFILE_END = 8'h80;
  localparam logic [7:0] OFF_LOCK_PLI = 8'h80;
  localparam logic [7:0] OFF_LOSS_PLI = 8'h84;
  localparam logic [7:0] OFF_PROMPT_MIN = 8'h88;
  localparam logic [7:0] OFF_LOCK_COUNTS = 8'h8C;
  localparam logic [7:0] OFF_CN0_CTRL = 8'h90;
  localparam logic [7:0] OFF_SLIP_THR = 8'h94;
  localparam logic [7:0] OFF_EVENT_DROPS = 8'h98;
  localparam logic [7:0] OFF_CMD_DROPS = 8'h9C;
  localparam logic [7:0] OFF_COAST_CTRL = 8'hA0;
  localparam logic [7:0] OFF_PULLIN_LIMIT = 8'hA4;
  localparam logic [7:0] OFF_REACQ_CTRL = 8'hA8;
  localparam logic [7:0] OFF_RERUNS = 8'hAC;
  localparam logic [7:0] OFF_BUMP_CTRL = 8'hB0;
  localparam logic [7:0] OFF_SYNC_CTRL = 8'hB4;
  localparam logic [7:0] OFF_HANDOVER_RETRY = 8'hB8;
  localparam logic [7:0] OFF_CN0_OFFSET_E1 = 8'hBC;
  localparam int unsigned PROFILE_WORDS = 8;

  // RESET VALUES
  localparam logic [31:0] LOCK_PLI_RESET = 32'd26214;  // 0.8
  localparam logic [31:0] LOSS_PLI_RESET = 32'd16384;  // 0.5
  localparam logic [31:0] LOCK_COUNTS_RESET = 32'h0000_1414;
  localparam logic [31:0] CN0_CTRL_RESET = 32'h0000_0005;
  localparam logic [31:0] COAST_CTRL_RESET = 32'h0005_0032;  // return 5, window 50
  localparam logic [31:0] PULLIN_LIMIT_RESET = 32'h0000_0064;  // 100
  localparam logic [31:0] REACQ_CTRL_RESET = 32'h0003_01F4;  // attempts 3, time-out 500
  localparam logic [31:0] SYNC_CTRL_RESET = 32'h0000_0002;
  localparam logic [31:0] HANDOVER_RETRY_RESET = 32'd50;

  // The reset is 10 log10(10/4) dB, so at one dump per epoch E1 readings at this reset and L1C
  // readings at the CN0_CTRL reset are off by the same amount.
  localparam logic [31:0] CN0_OFFSET_E1_RESET = 32'd1019;

  logic     [PROFILES-1:0][PROFILE_WORDS-1:0][31:0] profile_r;
  logic     [        31:0]                          lock_pli_r;
  logic     [        31:0]                          loss_pli_r;
  logic     [        31:0]                          prompt_min_r;
  logic     [        31:0]                          lock_counts_r;
  logic     [        31:0]                          cn0_ctrl_r;
  logic     [        31:0]                          slip_thr_r;
  logic     [        31:0]                          coast_ctrl_r;
  logic     [        31:0]                          pullin_limit_r;
  logic     [        31:0]                          reacq_ctrl_r;
  logic     [        31:0]                          bump_ctrl_r;
  logic     [        31:0]                          sync_ctrl_r;
  logic     [        31:0]                          handover_retry_r;
  logic     [        31:0]                          cn0_offset_e1_r;
  reg_rsp_t                                         rsp_r;

  logic     [         7:0]                          offset;
  logic                                             in_window;
  logic                                             hit_profile;
  logic     [         1:0]                          profile_index;
  logic     [         2:0]                          profile_word;
  logic                                             mapped;
  logic     [        31:0]                          read_word;
  logic     [        31:0]                          byte_mask;
  logic     [        31:0]                          write_mask;

  // DECODE
  always_comb begin
    offset = i_reg_req.addr[7:0];
    in_window = (i_reg_req.addr[11:8] == '0);
    hit_profile = in_window && (offset < PROFILE_END);
    profile_index = offset[6:5];
    profile_word = offset[4:2];
    byte_mask = {
      {8{i_reg_req.wstrb[3]}},
      {8{i_reg_req.wstrb[2]}},
      {8{i_reg_req.wstrb[1]}},
      {8{i_reg_req.wstrb[0]}}
    };
    mapped = hit_profile;
    read_word = '0;
    write_mask = byte_mask;
    if (hit_profile) begin
      read_word = profile_r[profile_index][profile_word];
      if (profile_word == 3'd7) begin
        write_mask = byte_mask & 32'h0000_0001;
      end
    end else if (in_window) begin
      mapped = 1'b1;
      unique case ({
        offset[7:2], 2'b00
      })
        OFF_LOCK_PLI: begin
          read_word  = lock_pli_r;
          write_mask = byte_mask & 32'h0000_FFFF;
        end
        OFF_LOSS_PLI: begin
          read_word  = loss_pli_r;
          write_mask = byte_mask & 32'h0000_FFFF;
        end
        OFF_PROMPT_MIN:  read_word = prompt_min_r;
        OFF_LOCK_COUNTS: begin
          read_word  = lock_counts_r;
          write_mask = byte_mask & 32'h0000_FFFF;
        end
        OFF_CN0_CTRL: begin
          read_word  = cn0_ctrl_r;
          write_mask = byte_mask & 32'hFFFF_0007;
        end
        OFF_SLIP_THR:    read_word = slip_thr_r;
        OFF_EVENT_DROPS: read_word = i_event_drops;
        OFF_CMD_DROPS:   read_word = i_cmd_drops;
        OFF_COAST_CTRL: begin
          read_word  = coast_ctrl_r;
          write_mask = byte_mask & 32'h00FF_FFFF;
        end
        OFF_PULLIN_LIMIT: begin
          read_word  = pullin_limit_r;
          write_mask = byte_mask & 32'h0000_FFFF;
        end
        OFF_REACQ_CTRL: begin
          read_word  = reacq_ctrl_r;
          write_mask = byte_mask & 32'h00FF_FFFF;
        end
        OFF_RERUNS:      read_word = i_reruns;
        OFF_BUMP_CTRL: begin
          read_word  = bump_ctrl_r;
          write_mask = byte_mask & 32'h0000_00FF;
        end
        OFF_SYNC_CTRL: begin
          read_word  = sync_ctrl_r;
          write_mask = byte_mask & 32'h0000_003F;
        end
        OFF_HANDOVER_RETRY: begin
          read_word  = handover_retry_r;
          write_mask = byte_mask & 32'h0000_FFFF;
        end
        OFF_CN0_OFFSET_E1: begin
          read_word  = cn0_offset_e1_r;
          write_mask = byte_mask & 32'h0000_FFFF;
        end
        default:         mapped = 1'b0;
      endcase
    end
  end

  // WRITES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      profile_r        <= '0;
      lock_pli_r       <= LOCK_PLI_RESET;
      loss_pli_r       <= LOSS_PLI_RESET;
      prompt_min_r     <= '0;
      lock_counts_r    <= LOCK_COUNTS_RESET;
      cn0_ctrl_r       <= CN0_CTRL_RESET;
      slip_thr_r       <= '0;
      coast_ctrl_r     <= COAST_CTRL_RESET;
      pullin_limit_r   <= PULLIN_LIMIT_RESET;
      reacq_ctrl_r     <= REACQ_CTRL_RESET;
      bump_ctrl_r      <= '0;
      sync_ctrl_r      <= SYNC_CTRL_RESET;
      handover_retry_r <= HANDOVER_RETRY_RESET;
      cn0_offset_e1_r  <= CN0_OFFSET_E1_RESET;
    end else if (i_reg_req.valid && i_reg_req.write) begin
      if (hit_profile) begin
        profile_r[profile_index][profile_word] <=
            (profile_r[profile_index][profile_word] & ~write_mask) | (i_reg_req.wdata & write_mask);
      end else if (in_window) begin
        unique case ({
          offset[7:2], 2'b00
        })
          OFF_LOCK_PLI: lock_pli_r <= (lock_pli_r & ~write_mask) | (i_reg_req.wdata & write_mask);
          OFF_LOSS_PLI: loss_pli_r <= (loss_pli_r & ~write_mask) | (i_reg_req.wdata & write_mask);
          OFF_PROMPT_MIN:
          prompt_min_r <= (prompt_min_r & ~write_mask) | (i_reg_req.wdata & write_mask);
          OFF_LOCK_COUNTS:
          lock_counts_r <= (lock_counts_r & ~write_mask) | (i_reg_req.wdata & write_mask);
          OFF_CN0_CTRL: cn0_ctrl_r <= (cn0_ctrl_r & ~write_mask) | (i_reg_req.wdata & write_mask);
          OFF_SLIP_THR: slip_thr_r <= (slip_thr_r & ~write_mask) | (i_reg_req.wdata & write_mask);
          OFF_COAST_CTRL:
          coast_ctrl_r <= (coast_ctrl_r & ~write_mask) | (i_reg_req.wdata & write_mask);
          OFF_PULLIN_LIMIT:
          pullin_limit_r <= (pullin_limit_r & ~write_mask) | (i_reg_req.wdata & write_mask);
          OFF_REACQ_CTRL:
          reacq_ctrl_r <= (reacq_ctrl_r & ~write_mask) | (i_reg_req.wdata & write_mask);
          OFF_BUMP_CTRL:
          bump_ctrl_r <= (bump_ctrl_r & ~write_mask) | (i_reg_req.wdata & write_mask);
          OFF_SYNC_CTRL:
          sync_ctrl_r <= (sync_ctrl_r & ~write_mask) | (i_reg_req.wdata & write_mask);
          OFF_HANDOVER_RETRY:
          handover_retry_r <= (handover_retry_r & ~write_mask) | (i_reg_req.wdata & write_mask);
          OFF_CN0_OFFSET_E1:
          cn0_offset_e1_r <= (cn0_offset_e1_r & ~write_mask) | (i_reg_req.wdata & write_mask);
          default: ;
        endcase
      end
    end
  end

  // RESPONSE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r.ready <= i_reg_req.valid;
      rsp_r.error <= i_reg_req.valid && !mapped;
      rsp_r.rdata <= (i_reg_req.valid && !i_reg_req.write && mapped) ? read_word : '0;
    end
  end

  assign o_reg_rsp = rsp_r;

  // FIELDS
  for (genvar p = 0; p < PROFILES; p++) begin : g_profile
    assign o_profile[p].pll_k0      = profile_r[p][0];
    assign o_profile[p].pll_k1      = profile_r[p][1];
    assign o_profile[p].pll_k2      = profile_r[p][2];
    assign o_profile[p].fll_k       = profile_r[p][3];
    assign o_profile[p].dll_k0      = profile_r[p][4];
    assign o_profile[p].dll_k1      = profile_r[p][5];
    assign o_profile[p].aid_ratio   = profile_r[p][6];
    assign o_profile[p].third_order = profile_r[p][7][0];
  end

  assign o_lock_cfg.lock_pli          = lock_pli_r[15:0];
  assign o_lock_cfg.loss_pli          = loss_pli_r[15:0];
  assign o_lock_cfg.prompt_min        = prompt_min_r;
  assign o_lock_cfg.lock_dumps        = lock_counts_r[7:0];
  assign o_lock_cfg.loss_dumps        = lock_counts_r[15:8];
  assign o_lock_cfg.cn0_log2          = cn0_ctrl_r[2:0];
  assign o_lock_cfg.cn0_offset        = cn0_ctrl_r[31:16];
  assign o_lock_cfg.slip_thr          = slip_thr_r;

  assign o_recover_cfg.coast_window   = coast_ctrl_r[15:0];
  assign o_recover_cfg.return_dumps   = coast_ctrl_r[23:16];
  assign o_recover_cfg.pullin_limit   = pullin_limit_r[15:0];
  assign o_recover_cfg.reacq_timeout  = reacq_ctrl_r[15:0];
  assign o_recover_cfg.reacq_attempts = reacq_ctrl_r[23:16];
  assign o_recover_cfg.bump_limit     = bump_ctrl_r[7:0];
  assign o_sync_mismatch              = sync_ctrl_r[MISMATCH_W-1:0];
  assign o_handover_retry             = handover_retry_r[RECOVER_W-1:0];
  assign o_cn0_offset_e1              = cn0_offset_e1_r[15:0];

`ifndef SYNTHESIS
  property p_one_response;
    @(posedge i_clk) disable iff (!i_rst_n) i_reg_req.valid |=> o_reg_rsp.ready;
  endproperty
  a_one_response :
  assert property (p_one_response);
`endif

endmodule
