// Register window of the DMA with ring settings, ring status and the code-load command.
module mls_dma_regs
  import mls_pkg::*;
  import mls_axi_pkg::*;
  import mls_host_pkg::*;
#(
    parameter int unsigned RINGS = 3
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // RING SETTINGS
    output logic [ADDR_W-1:0] o_base    [RINGS],
    output logic [      31:0] o_mask    [RINGS],
    output logic              o_enable  [RINGS],
    output logic [      31:0] o_rd_index[RINGS],
    output logic              o_restart [RINGS],

    // RING STATUS
    input logic [31:0] i_wr_index   [RINGS],
    input logic [31:0] i_issue_index[RINGS],
    input logic [31:0] i_drops      [RINGS],
    input logic        i_stopped    [RINGS],
    input logic        i_busy       [RINGS],

    // CODE LOADS
    output logic               o_load_start,
    output logic  [ADDR_W-1:0] o_load_addr,
    output logic  [       8:0] o_load_words,
    output chan_t              o_load_channel,
    output logic               o_load_inject,
    output logic  [       8:0] o_load_inject_word,
    input  logic               i_load_pending,
    input  logic               i_load_result_valid,
    input  logic  [       1:0] i_load_result
);

  localparam int unsigned MAX_LOG2_SIZE = 24;
  localparam int unsigned RING_W = 2;
  localparam int unsigned RING_SLOTS = 1 << RING_W;

  // RING REGISTER OFFSETS
  localparam logic [4:0] RING_BASE_LO = 5'h00;
  localparam logic [4:0] RING_BASE_HI = 5'h04;
  localparam logic [4:0] RING_CTRL = 5'h08;
  localparam logic [4:0] RING_STATUS = 5'h0C;
  localparam logic [4:0] RING_RD_INDEX = 5'h10;
  localparam logic [4:0] RING_WR_INDEX = 5'h14;
  localparam logic [4:0] RING_ISSUE_INDEX = 5'h18;
  localparam logic [4:0] RING_DROPS = 5'h1C;

  // LOAD REGISTER OFFSETS
  localparam logic [7:0] LOAD_ADDR_LO = 8'h60;
  localparam logic [7:0] LOAD_ADDR_HI = 8'h64;
  localparam logic [7:0] LOAD_WORDS = 8'h68;
  localparam logic [7:0] LOAD_CMD = 8'h6C;
  localparam logic [7:0] LOAD_STATUS = 8'h70;

  // RING SETTINGS
  logic       [ADDR_W-1:0] base_r                                     [     RINGS];
  logic       [       4:0] log2_size_r                                [     RINGS];
  logic       [      31:0] mask_r                                     [     RINGS];
  logic                    enable_r                                   [     RINGS];
  logic       [      31:0] rd_index_r                                 [     RINGS];
  logic                    restart_r                                  [     RINGS];
  ring_view_t              view                                       [RING_SLOTS];

  // LOAD SETTINGS
  logic       [ADDR_W-1:0] load_addr_r;
  logic       [       8:0] load_words_r;
  logic                    load_start_r;
  chan_t                   load_channel_r;
  logic                    load_inject_r;
  logic       [       8:0] load_inject_word_r;
  logic       [       2:0] load_status_r;  // done, AXI error, refused

  // ACCESS
  logic                    wr;
  logic                    in_ring;
  logic       [RING_W-1:0] ring;
  logic       [       4:0] offset;
  logic       [      31:0] wmask;
  logic                    error_nxt;
  logic       [      31:0] rdata_nxt;
  logic                    rsp_ready_r;
  logic                    rsp_error_r;
  logic       [      31:0] rsp_rdata_r;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  assign wr = i_reg_req.valid && i_reg_req.write;
  assign ring = i_reg_req.addr[6:5];
  assign offset = i_reg_req.addr[4:0];
  assign in_ring = (i_reg_req.addr[11:7] == '0) && (32'(ring) < RINGS);
  assign wmask = {
    {8{i_reg_req.wstrb[3]}},
    {8{i_reg_req.wstrb[2]}},
    {8{i_reg_req.wstrb[1]}},
    {8{i_reg_req.wstrb[0]}}
  };

  if (RINGS > RING_SLOTS) begin : g_check_rings
    $error("RINGS must fit the two-bit ring number");
  end

  // RING READ VIEW
  // The ring number has four values for three rings, so the spare view entries are tied to zero
  // and every read by ring number stays inside the array.
  for (genvar r = 0; r < RING_SLOTS; r++) begin : g_view
    if (r < RINGS) begin : g_ring
      always_comb begin
        view[r]             = '0;
        view[r].base        = base_r[r];
        view[r].log2_size   = log2_size_r[r];
        view[r].enable      = enable_r[r];
        view[r].rd_index    = rd_index_r[r];
        view[r].wr_index    = i_wr_index[r];
        view[r].issue_index = i_issue_index[r];
        view[r].drops       = i_drops[r];
        view[r].stopped     = i_stopped[r];
        view[r].busy        = i_busy[r];
      end
    end else begin : g_spare
      assign view[r] = '0;
    end
  end

  // DECODE
  // Base and size are fixed while a ring runs, and a ring restarts only with no write in flight.
  // The size field of CTRL is taken only by a write to a disabled ring.
  always_comb begin
    rdata_nxt = '0;
    error_nxt = 1'b0;
    if (in_ring) begin
      unique case (offset)
        RING_BASE_LO: begin
          rdata_nxt = view[ring].base[31:0];
          error_nxt = i_reg_req.write && view[ring].enable;
        end
        RING_BASE_HI: begin
          rdata_nxt = 32'(view[ring].base[ADDR_W-1:32]);
          error_nxt = i_reg_req.write && view[ring].enable;
        end
        RING_CTRL: begin
          rdata_nxt = {19'd0, view[ring].log2_size, 7'd0, view[ring].enable};
          if (i_reg_req.write && !view[ring].enable) begin
            error_nxt = (i_reg_req.wstrb[0] && i_reg_req.wdata[0] && view[ring].busy) ||
                        (i_reg_req.wstrb[1] && (i_reg_req.wdata[12:8] > 5'(MAX_LOG2_SIZE)));
          end
        end
        RING_STATUS:      rdata_nxt = {30'd0, view[ring].busy, view[ring].stopped};
        RING_RD_INDEX:    rdata_nxt = view[ring].rd_index;
        RING_WR_INDEX:    rdata_nxt = view[ring].wr_index;
        RING_ISSUE_INDEX: rdata_nxt = view[ring].issue_index;
        RING_DROPS:       rdata_nxt = view[ring].drops;
        default:          error_nxt = 1'b1;
      endcase
    end else begin
      unique case (i_reg_req.addr[7:0])
        LOAD_ADDR_LO: rdata_nxt = load_addr_r[31:0];
        LOAD_ADDR_HI: rdata_nxt = 32'(load_addr_r[ADDR_W-1:32]);
        LOAD_WORDS:   rdata_nxt = 32'(load_words_r);
        LOAD_CMD: begin
          rdata_nxt = '0;
          error_nxt = i_reg_req.write && i_load_pending;
        end
        LOAD_STATUS: begin
          rdata_nxt = {19'd0, load_channel_r, 4'd0, load_status_r, i_load_pending};
        end
        default:      error_nxt = 1'b1;
      endcase
      if (i_reg_req.addr[11:8] != '0) begin
        error_nxt = 1'b1;
      end
    end
  end

  // RING REGISTERS
  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    localparam logic [1:0] RING = 2'(r);
    localparam int unsigned ALIGN = (r == 0) ? 6 : 7;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        base_r[r]      <= '0;
        log2_size_r[r] <= '0;
        mask_r[r]      <= '0;
        enable_r[r]    <= 1'b0;
        rd_index_r[r]  <= '0;
        restart_r[r]   <= 1'b0;
      end else begin
        restart_r[r] <= 1'b0;
        if (wr && in_ring && (ring == RING) && !error_nxt) begin
          unique case (offset)
            RING_BASE_LO: begin
              base_r[r][31:0] <= merge(base_r[r][31:0], i_reg_req.wdata, wmask);
              base_r[r][ALIGN-1:0] <= '0;
            end
            RING_BASE_HI: begin
              base_r[r][ADDR_W-1:32] <= i_reg_req.wstrb[0] ? i_reg_req.wdata[ADDR_W-33:0] :
                                                             base_r[r][ADDR_W-1:32];
            end
            RING_CTRL: begin
              if (i_reg_req.wstrb[0]) begin
                enable_r[r] <= i_reg_req.wdata[0];
                if (i_reg_req.wdata[0] && !enable_r[r]) begin
                  restart_r[r]  <= 1'b1;
                  rd_index_r[r] <= '0;
                end
              end
              if (i_reg_req.wstrb[1] && !enable_r[r]) begin
                log2_size_r[r] <= i_reg_req.wdata[12:8];
                mask_r[r]      <= ~(32'hFFFF_FFFF << i_reg_req.wdata[12:8]);
              end
            end
            RING_RD_INDEX: rd_index_r[r] <= merge(rd_index_r[r], i_reg_req.wdata, wmask);
            default: ;
          endcase
        end
      end
    end

    assign o_base[r]     = base_r[r];
    assign o_mask[r]     = mask_r[r];
    assign o_enable[r]   = enable_r[r];
    assign o_rd_index[r] = rd_index_r[r];
    assign o_restart[r]  = restart_r[r];
  end

  // LOAD REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_addr_r        <= '0;
      load_words_r       <= '0;
      load_start_r       <= 1'b0;
      load_channel_r     <= '0;
      load_inject_r      <= 1'b0;
      load_inject_word_r <= '0;
      load_status_r      <= '0;
    end else begin
      load_start_r <= 1'b0;
      if (wr && !in_ring && !error_nxt) begin
        unique case (i_reg_req.addr[7:0])
          LOAD_ADDR_LO: load_addr_r[31:0] <= merge(load_addr_r[31:0], i_reg_req.wdata, wmask);
          LOAD_ADDR_HI: begin
            load_addr_r[ADDR_W-1:32] <= i_reg_req.wstrb[0] ? i_reg_req.wdata[ADDR_W-33:0] :
                                                             load_addr_r[ADDR_W-1:32];
          end
          LOAD_WORDS: begin
            load_words_r <= (load_words_r & ~wmask[8:0]) | (i_reg_req.wdata[8:0] & wmask[8:0]);
          end
          LOAD_CMD: begin
            load_start_r       <= 1'b1;
            load_channel_r     <= i_reg_req.wdata[4:0];
            load_inject_r      <= i_reg_req.wdata[8];
            load_inject_word_r <= i_reg_req.wdata[24:16];
            load_status_r      <= '0;
          end
          default:      ;
        endcase
      end
      if (i_load_result_valid) begin
        load_status_r <= 3'b001 << (i_load_result - 1'b1);
      end
    end
  end

  assign o_load_start       = load_start_r;
  assign o_load_addr        = load_addr_r;
  assign o_load_words       = load_words_r;
  assign o_load_channel     = load_channel_r;
  assign o_load_inject      = load_inject_r;
  assign o_load_inject_word = load_inject_word_r;

  // RESPONSE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_ready_r <= 1'b0;
      rsp_error_r <= 1'b0;
      rsp_rdata_r <= '0;
    end else begin
      rsp_ready_r <= i_reg_req.valid;
      rsp_error_r <= i_reg_req.valid && error_nxt;
      rsp_rdata_r <= (i_reg_req.valid && !i_reg_req.write && !error_nxt) ? rdata_nxt : '0;
    end
  end

  always_comb begin
    o_reg_rsp       = '0;
    o_reg_rsp.ready = rsp_ready_r;
    o_reg_rsp.error = rsp_error_r;
    o_reg_rsp.rdata = rsp_rdata_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_cycle_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg_req.valid |=> o_reg_rsp.ready);
  a_start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_start |-> !$past(i_load_pending));
`endif

endmodule
