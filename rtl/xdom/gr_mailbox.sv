// Four-phase mailbox, bunch to core

module gr_mailbox #(
    parameter int REQ_W = 32,
    parameter int RSP_W = 32
) (
    // Bunch side
    input  logic             i_bclk,
    input  logic             i_brst_n,
    input  logic             i_req_valid,
    output logic             o_req_ready,
    input  logic [REQ_W-1:0] i_req_data,
    output logic             o_rsp_valid,
    output logic [RSP_W-1:0] o_rsp_data,
    output logic             o_rsp_not_ready,
    input  logic             i_core_in_reset,

    // Core side
    input  logic             i_cclk,
    input  logic             i_crst_n,
    output logic             o_creq_valid,
    output logic [REQ_W-1:0] o_creq_data,
    input  logic             i_crsp_valid,
    input  logic [RSP_W-1:0] i_crsp_data
);

  typedef enum logic [1:0] {
    BUNCH_IDLE    = 2'd0,
    BUNCH_REQUEST = 2'd1,
    BUNCH_RELEASE = 2'd2
  } bunch_state_e;

  typedef enum logic [1:0] {
    CORE_IDLE  = 2'd0,
    CORE_SERVE = 2'd1,
    CORE_ACK   = 2'd2
  } core_state_e;

  bunch_state_e bunch_state_r;
  bunch_state_e bunch_state_nxt;
  logic req_level_r;
  logic req_level_nxt;
  logic [REQ_W-1:0] req_data_r;
  logic rsp_valid_r;
  logic rsp_valid_nxt;
  logic rsp_not_ready_r;
  logic rsp_not_ready_nxt;
  logic [RSP_W-1:0] rsp_data_r;
  logic take_response;
  logic ack_bsync;
  logic accept;
  logic launch;

  core_state_e core_state_r;
  core_state_e core_state_nxt;
  logic req_csync;
  logic ack_r;
  logic ack_nxt;
  logic creq_valid_r;
  logic creq_valid_nxt;
  logic [REQ_W-1:0] creq_data_r;
  logic [RSP_W-1:0] crsp_data_r;
  logic take_request;
  logic keep_response;

  // ---------------------------------------------------------------------------
  // Bunch side

  // Take a request when idle; a request to a core in reset is answered at once
  assign o_req_ready = i_brst_n && (bunch_state_r == BUNCH_IDLE) && (i_core_in_reset || !ack_bsync);
  assign accept = i_req_valid && o_req_ready;
  assign launch = accept && !i_core_in_reset;

  always_comb begin
    bunch_state_nxt = bunch_state_r;
    req_level_nxt = req_level_r;
    rsp_valid_nxt = 1'b0;
    rsp_not_ready_nxt = rsp_not_ready_r;
    take_response = 1'b0;
    case (bunch_state_r)
      BUNCH_IDLE: begin
        if (launch) begin
          req_level_nxt   = 1'b1;
          bunch_state_nxt = BUNCH_REQUEST;
        end else if (accept) begin
          rsp_valid_nxt = 1'b1;
          rsp_not_ready_nxt = 1'b1;
        end
      end
      BUNCH_REQUEST: begin
        if (i_core_in_reset) begin
          req_level_nxt = 1'b0;
          rsp_valid_nxt = 1'b1;
          rsp_not_ready_nxt = 1'b1;
          bunch_state_nxt = BUNCH_IDLE;
        end else if (ack_bsync) begin
          req_level_nxt = 1'b0;
          rsp_valid_nxt = 1'b1;
          rsp_not_ready_nxt = 1'b0;
          take_response = 1'b1;
          bunch_state_nxt = BUNCH_RELEASE;
        end
      end
      BUNCH_RELEASE: begin
        if (!ack_bsync || i_core_in_reset) begin
          bunch_state_nxt = BUNCH_IDLE;
        end
      end
      default: bunch_state_nxt = BUNCH_IDLE;
    endcase
  end

  // Update the bunch-side control
  always_ff @(posedge i_bclk) begin
    if (!i_brst_n) begin
      bunch_state_r <= BUNCH_IDLE;
      req_level_r <= 1'b0;
      rsp_valid_r <= 1'b0;
      rsp_not_ready_r <= 1'b0;
    end else begin
      bunch_state_r <= bunch_state_nxt;
      req_level_r <= req_level_nxt;
      rsp_valid_r <= rsp_valid_nxt;
      rsp_not_ready_r <= rsp_not_ready_nxt;
    end
  end

  // Hold the request data while the level is up
  always_ff @(posedge i_bclk) begin
    if (launch) begin
      req_data_r <= i_req_data;
    end
  end

  // Copy the response; the core holds it while its acknowledge is up
  always_ff @(posedge i_bclk) begin
    if (!i_brst_n) begin
      rsp_data_r <= '0;
    end else if (take_response) begin
      rsp_data_r <= crsp_data_r;
    end
  end

  gr_cell_sync u_ack_sync (
      .i_clk  (i_bclk),
      .i_rst_n(i_brst_n),
      .i_d    (ack_r),
      .o_q    (ack_bsync)
  );

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp_data = rsp_data_r;
  assign o_rsp_not_ready = rsp_not_ready_r;

  // ---------------------------------------------------------------------------
  // Core side

  gr_cell_sync u_req_sync (
      .i_clk  (i_cclk),
      .i_rst_n(i_crst_n),
      .i_d    (req_level_r),
      .o_q    (req_csync)
  );

  always_comb begin
    core_state_nxt = core_state_r;
    ack_nxt = ack_r;
    creq_valid_nxt = 1'b0;
    take_request = 1'b0;
    keep_response = 1'b0;
    case (core_state_r)
      CORE_IDLE: begin
        if (req_csync) begin
          creq_valid_nxt = 1'b1;
          take_request   = 1'b1;
          core_state_nxt = CORE_SERVE;
        end
      end
      CORE_SERVE: begin
        if (i_crsp_valid) begin
          if (req_csync) begin
            ack_nxt = 1'b1;
            keep_response = 1'b1;
            core_state_nxt = CORE_ACK;
          end else begin
            core_state_nxt = CORE_IDLE;
          end
        end
      end
      CORE_ACK: begin
        if (!req_csync) begin
          ack_nxt = 1'b0;
          core_state_nxt = CORE_IDLE;
        end
      end
      default: core_state_nxt = CORE_IDLE;
    endcase
  end

  // Update the core-side control
  always_ff @(posedge i_cclk) begin
    if (!i_crst_n) begin
      core_state_r <= CORE_IDLE;
      ack_r <= 1'b0;
      creq_valid_r <= 1'b0;
    end else begin
      core_state_r <= core_state_nxt;
      ack_r <= ack_nxt;
      creq_valid_r <= creq_valid_nxt;
    end
  end

  // Capture the request only after the synchronized level has risen
  always_ff @(posedge i_cclk) begin
    if (take_request) begin
      creq_data_r <= req_data_r;
    end
  end

  always_ff @(posedge i_cclk) begin
    if (keep_response) begin
      crsp_data_r <= i_crsp_data;
    end
  end

  assign o_creq_valid = creq_valid_r;
  assign o_creq_data  = creq_data_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  logic outstanding_r;
  logic req_level_past;
  logic [REQ_W-1:0] req_data_past;
  logic core_in_reset_past;

  // Track the open request and the previous cycle
  always_ff @(posedge i_bclk) begin
    if (!i_brst_n) begin
      outstanding_r <= 1'b0;
    end else if (accept) begin
      outstanding_r <= 1'b1;
    end else if (rsp_valid_r) begin
      outstanding_r <= 1'b0;
    end
    req_level_past <= req_level_r;
    req_data_past <= req_data_r;
    core_in_reset_past <= i_core_in_reset;
  end

  // Bunch side
  a_one_request_at_a_time :
  assert property (@(posedge i_bclk) disable iff (!i_brst_n) accept |-> !outstanding_r)
  else $error("gr_mailbox: request accepted before the previous one was answered");

  a_response_answers_request :
  assert property (@(posedge i_bclk) disable iff (!i_brst_n) rsp_valid_r |-> outstanding_r)
  else $error("gr_mailbox: response without a request");

  a_response_one_cycle :
  assert property (@(posedge i_bclk) disable iff (!i_brst_n) rsp_valid_r |=> !rsp_valid_r)
  else $error("gr_mailbox: response longer than one cycle");

  a_req_rise_after_ack_low :
  assert property (@(posedge i_bclk) disable iff (!i_brst_n)
      (!req_level_r && req_level_nxt) |-> !ack_bsync)
  else $error("gr_mailbox: request raised before the acknowledge fell");

  a_req_held_until_ack :
  assert property (@(posedge i_bclk) disable iff (!i_brst_n)
      (req_level_r && !ack_bsync && !i_core_in_reset) |=> req_level_r)
  else $error("gr_mailbox: request dropped before it was acknowledged");

  a_req_data_stable :
  assert property (@(posedge i_bclk) disable iff (!i_brst_n)
      (req_level_r && req_level_past) |-> (req_data_r == req_data_past))
  else $error("gr_mailbox: request data changed while the request was up");

  a_not_ready_only_in_reset :
  assert property (@(posedge i_bclk) disable iff (!i_brst_n)
      (rsp_valid_r && rsp_not_ready_r) |-> core_in_reset_past)
  else $error("gr_mailbox: not-ready answer while the core was up");

  a_ready_low_in_reset :
  assert property (@(posedge i_bclk) !i_brst_n |-> !o_req_ready)
  else $error("gr_mailbox: request port ready in reset");

  // Core side
  a_ack_rises_with_req :
  assert property (@(posedge i_cclk) disable iff (!i_crst_n) (!ack_r && ack_nxt) |-> req_csync)
  else $error("gr_mailbox: acknowledge raised without a request");

  a_ack_falls_after_req :
  assert property (@(posedge i_cclk) disable iff (!i_crst_n) (ack_r && !ack_nxt) |-> !req_csync)
  else $error("gr_mailbox: acknowledge dropped while the request was up");

  a_response_when_served :
  assert property (@(posedge i_cclk) disable iff (!i_crst_n)
      i_crsp_valid |-> (core_state_r == CORE_SERVE))
  else $error("gr_mailbox: core response without a request in service");

  a_core_request_pulse :
  assert property (@(posedge i_cclk) disable iff (!i_crst_n) creq_valid_r |=> !creq_valid_r)
  else $error("gr_mailbox: core request longer than one cycle");
`endif

endmodule
