// AXI4 write manager that places eigenvalue reports into the report ring.
module cm_report_axi
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    ctl_all_soft_reset,
    // ring registers
    input  logic      [          31:0]              ctl_rpt_ring_base,
    input  logic      [          15:0]              ctl_rpt_ring_size,
    input  logic      [          15:0]              ctl_rpt_rd_ptr,
    input  logic                                    ctl_rpt_ring_clear,
    output logic      [          15:0]              rpt_ctl_wr_ptr,
    output cm_alarm_t                               rpt_ctl_alarm,
    output logic                                    rpt_ctl_quiet,
    output logic                                    rpt_ctl_busy,
    // UL position, to find the frame and slot of an occasion
    input  logic                                    tim_ctl_ul_valid,
    input  logic      [    SLOT_W-1:0]              tim_ctl_ul_slot,
    input  logic      [           9:0]              tim_ctl_ul_frame,
    input  logic      [ABS_SLOT_W-1:0]              tim_ctl_ul_abs_slot,
    // report records, held by the source until ready
    input  logic                                    sel_ctl_rpt_valid,
    output logic                                    ctl_sel_rpt_ready,
    input  logic      [          63:0]              sel_ctl_rpt_header,
    input  logic      [     N_ANT-1:0][JAC_A_W-1:0] sel_ctl_rpt_eigen,
    // AXI4 write channels
    output logic                                    m_axi_awvalid,
    input  logic                                    m_axi_awready,
    output logic      [           3:0]              m_axi_awid,
    output logic      [          31:0]              m_axi_awaddr,
    output logic      [           7:0]              m_axi_awlen,
    output logic      [           2:0]              m_axi_awsize,
    output logic      [           1:0]              m_axi_awburst,
    output logic      [           3:0]              m_axi_awcache,
    output logic      [           2:0]              m_axi_awprot,
    output logic                                    m_axi_wvalid,
    input  logic                                    m_axi_wready,
    output logic      [          63:0]              m_axi_wdata,
    output logic      [           7:0]              m_axi_wstrb,
    output logic                                    m_axi_wlast,
    input  logic                                    m_axi_bvalid,
    output logic                                    m_axi_bready,
    input  logic      [           3:0]              m_axi_bid,
    input  logic      [           1:0]              m_axi_bresp
);

  localparam int unsigned BEATS = N_ANT / 2 + 1;  // header and two eigenvalues a beat
  localparam int unsigned BEAT_INDEX_W = $clog2(BEATS + 1);
  localparam int unsigned SLOT_SHIFT = 9;  // 512-byte report slots
  localparam int unsigned OUTSTANDING_MAX = 2;
  localparam int unsigned HISTORY = 16;  // recent slots whose frame and slot are kept
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef enum logic [1:0] {
    IDLE,
    ADDR,
    DATA,
    RELEASE
  } state_e;

  typedef struct packed {
    logic                  valid;
    logic [ABS_SLOT_W-1:0] abs_slot;
    logic [9:0]            frame;
    logic [SLOT_W-1:0]     slot;
  } position_t;

  // ---------------------------------------------------------------------------
  // SLOT HISTORY
  // ---------------------------------------------------------------------------
  // Reports name their occasion by absolute slot only, so the frame and slot of the last 16 slots are kept
  position_t [   HISTORY-1:0] history;
  logic      [ABS_SLOT_W-1:0] last_abs;
  logic                       last_valid;
  logic                       history_write;
  position_t                  found;

  assign history_write = tim_ctl_ul_valid && (!last_valid || (tim_ctl_ul_abs_slot != last_abs));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_abs   <= '0;
    end else begin
      last_valid <= tim_ctl_ul_valid;
      last_abs   <= tim_ctl_ul_abs_slot;
    end
  end

  for (genvar entry = 0; entry < HISTORY; entry++) begin : g_history
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        history[entry] <= '0;
      end else if (history_write && (tim_ctl_ul_abs_slot[3:0] == 4'(entry))) begin
        history[entry] <= '{
            valid: 1'b1,
            abs_slot: tim_ctl_ul_abs_slot,
            frame: tim_ctl_ul_frame,
            slot: tim_ctl_ul_slot
        };
      end
    end
  end

  assign found = history[sel_ctl_rpt_header[3:0]];

  // The manager fills the frame, the slot and their flag itself
  logic unused_header;

  assign unused_header = ^{sel_ctl_rpt_header[50], sel_ctl_rpt_header[31:16]};

  // ---------------------------------------------------------------------------
  // RING SPACE
  // ---------------------------------------------------------------------------
  state_e        state;
  logic   [15:0] alloc_ptr;
  logic   [15:0] alloc_next;
  logic   [15:0] wr_ptr;
  logic   [ 1:0] outstanding;
  logic          ring_full;
  logic          issue;
  logic          discard;
  logic          full_drop;
  logic          burst_open;
  logic          response_owed;
  logic          response;
  logic          last_accepted;

  assign alloc_next = (alloc_ptr + 16'd1 >= ctl_rpt_ring_size) ? 16'd0 : alloc_ptr + 16'd1;
  assign ring_full = (ctl_rpt_ring_size < 16'd2) || (alloc_next == ctl_rpt_rd_ptr);

  assign discard = (state == IDLE) && sel_ctl_rpt_valid && ctl_all_soft_reset;
  // A record waits out the cycle in which a new ring takes effect
  assign full_drop = (state == IDLE) && sel_ctl_rpt_valid && !ctl_all_soft_reset &&
      !ctl_rpt_ring_clear && ring_full;
  assign issue = (state == IDLE) && sel_ctl_rpt_valid && !ctl_all_soft_reset &&
      !ctl_rpt_ring_clear && !ring_full && (outstanding < 2'(OUTSTANDING_MAX));
  assign burst_open = (state == ADDR) || (state == DATA);
  // A response is owed only after the last W beat of a burst. Any other response, such as one the memory still
  // owed across a hardware reset, is taken and ignored, so it moves neither the count nor the write pointer.
  assign response_owed = (outstanding > {1'b0, burst_open});
  assign response = m_axi_bvalid && m_axi_bready && response_owed;
  assign last_accepted = m_axi_wvalid && m_axi_wready && m_axi_wlast;

  // ---------------------------------------------------------------------------
  // POSITION OF THE OCCASION
  // ---------------------------------------------------------------------------
  logic        position_known;
  logic [15:0] position_field;  // header bits [31:16]
  logic        position_unknown;

  assign position_known = found.valid && (found.abs_slot == sel_ctl_rpt_header[ABS_SLOT_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_field   <= '0;
      position_unknown <= 1'b0;
    end else if (issue) begin
      position_field   <= position_known ? {found.frame, 1'b0, found.slot} : 16'd0;
      position_unknown <= !position_known;
    end
  end

  // ---------------------------------------------------------------------------
  // BURST STATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= IDLE;
    end else begin
      unique case (state)
        IDLE: begin
          if (issue) begin
            state <= ADDR;
          end else if (discard || full_drop) begin
            state <= RELEASE;
          end
        end
        ADDR: begin
          if (m_axi_awready) begin
            state <= DATA;
          end
        end
        DATA: begin
          if (last_accepted) begin
            state <= RELEASE;
          end
        end
        default: state <= IDLE;
      endcase
    end
  end

  assign ctl_sel_rpt_ready = (state == RELEASE);

  // ---------------------------------------------------------------------------
  // POINTERS AND OUTSTANDING BURSTS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
    end else if (ctl_rpt_ring_clear) begin
      alloc_ptr <= '0;
    end else if (issue) begin
      alloc_ptr <= alloc_next;
    end
  end

  // Responses come back in order because every burst uses ID 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
    end else if (ctl_rpt_ring_clear) begin
      wr_ptr <= '0;
    end else if (response) begin
      wr_ptr <= (wr_ptr + 16'd1 >= ctl_rpt_ring_size) ? 16'd0 : wr_ptr + 16'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (issue && !response) begin
      outstanding <= outstanding + 2'd1;
    end else if (response && !issue) begin
      outstanding <= outstanding - 2'd1;
    end
  end

  assign rpt_ctl_wr_ptr = wr_ptr;
  assign rpt_ctl_quiet  = (state == IDLE) && (outstanding == '0);
  assign rpt_ctl_busy   = sel_ctl_rpt_valid || !rpt_ctl_quiet;

  // ---------------------------------------------------------------------------
  // WRITE ADDRESS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr  <= '0;
    end else if (issue) begin
      m_axi_awvalid <= 1'b1;
      m_axi_awaddr  <= ctl_rpt_ring_base + {7'd0, alloc_ptr, SLOT_SHIFT'(0)};
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  assign m_axi_awid    = '0;
  assign m_axi_awlen   = 8'(BEATS - 1);
  assign m_axi_awsize  = 3'd3;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = '0;

  // ---------------------------------------------------------------------------
  // WRITE DATA
  // ---------------------------------------------------------------------------
  logic [BEAT_INDEX_W-1:0] beat;
  logic                    beat_load;
  logic [            63:0] beat_data;
  logic                    unused_bid;

  // Beats are read straight from the record, which the source holds until ready
  always_comb begin
    beat_data = {
      sel_ctl_rpt_header[63:51],
      position_unknown,
      sel_ctl_rpt_header[49:32],
      position_field,
      sel_ctl_rpt_header[15:0]
    };
    for (int index = 1; index < int'(BEATS); index++) begin
      if (beat == BEAT_INDEX_W'(index)) begin
        beat_data = {sel_ctl_rpt_eigen[2*index-1], sel_ctl_rpt_eigen[2*index-2]};
      end
    end
  end

  assign beat_load = (state == DATA) && (beat < BEAT_INDEX_W'(BEATS)) &&
      (!m_axi_wvalid || m_axi_wready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (state != DATA) begin
      beat <= '0;
    end else if (beat_load) begin
      beat <= beat + BEAT_INDEX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      m_axi_wdata  <= '0;
      m_axi_wlast  <= 1'b0;
    end else if (beat_load) begin
      m_axi_wvalid <= 1'b1;
      m_axi_wdata  <= beat_data;
      m_axi_wlast  <= (beat == BEAT_INDEX_W'(BEATS - 1));
    end else if (m_axi_wready) begin
      m_axi_wvalid <= 1'b0;
      m_axi_wlast  <= 1'b0;
    end
  end

  assign m_axi_wstrb = '1;
  assign unused_bid  = ^m_axi_bid;

  // ---------------------------------------------------------------------------
  // WRITE RESPONSE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ALARMS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_ctl_alarm <= '0;
    end else begin
      rpt_ctl_alarm             <= '0;
      rpt_ctl_alarm.report_drop <= full_drop;
      rpt_ctl_alarm.axi_error   <= response && (m_axi_bresp != RESP_OKAY);
    end
  end

endmodule
