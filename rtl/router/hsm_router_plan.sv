// ============================================================================
// hsm_router_plan.sv : message checks and issue plan of the router
// ============================================================================

module hsm_router_plan
  import hsm_pkg::*;
(
    input  msg_t                          msg,
    input  logic      [       FIRM_W-1:0] firm,
    input  logic                          priv_firm,
    input  logic                          issue_configured,
    input  logic      [              1:0] issue_phase,
    input  logic      [       LANE_W-1:0] word_lane,
    input  logic      [LOCAL_INSTR_W-1:0] word_local,
    input  logic      [      PRICE_W-1:0] word_base,
    input  logic      [      PRICE_W-1:0] word_ref,
    input  logic                          word_related,
    input  logic      [      LEVEL_W-1:0] issue_level,
    input  logic                          issue_in_band,
    input  logic                          table_lane_on,
    input  logic                          order_lane_on,
    input  logic      [    MAX_LANES-1:0] lanes_on,
    output logic      [              1:0] plan_direct_count,
    output event_t                        plan_event       [2],
    output logic      [    MAX_LANES-1:0] plan_lanes,
    output lane_cmd_t                     plan_cmd,
    output logic                          plan_special,
    output logic      [       LANE_W-1:0] plan_special_lane,
    output lane_cmd_t                     plan_special_cmd,
    output logic                          plan_walk,
    output logic                          plan_phase_update,
    output logic                          plan_ref_update
);

  order_id_t                msg_order_id;
  logic                     plan_reject;
  logic      [REASON_W-1:0] plan_reason;
  logic      [ LEVEL_W-1:0] add_level;

  assign msg_order_id = msg.order_id[ORDER_ID_W-1:0];

  assign add_level = msg.market ? (msg.side == SIDE_BUY ? '1 : '0) : issue_level;

  always_comb begin
    plan_reject              = 1'b0;
    plan_reason              = RSN_NONE;
    plan_direct_count        = 2'd0;
    plan_event[0]            = '0;
    plan_event[1]            = '0;
    plan_lanes               = '0;
    plan_cmd                 = '0;
    plan_special             = 1'b0;
    plan_special_lane        = word_lane;
    plan_special_cmd         = '0;
    plan_walk                = 1'b0;
    plan_phase_update        = 1'b0;
    plan_ref_update          = 1'b0;

    plan_cmd.last            = 1'b1;
    plan_cmd.session         = msg.session;
    plan_cmd.firm            = firm;
    plan_cmd.priv_firm       = priv_firm;
    plan_cmd.client_id       = msg.client_id;

    plan_event[0].last       = 1'b1;
    plan_event[0].session    = msg.session;
    plan_event[0].instrument = msg.instrument;
    plan_event[0].client_id  = msg.client_id;
    plan_event[1].last       = 1'b1;
    plan_event[1].instrument = msg.instrument;

    if (msg.verdict != RSN_NONE) begin
      plan_reject = 1'b1;
      plan_reason = msg.verdict;
    end else begin
      case (msg.msg_type)

        MSG_ADD: begin
          if (!issue_configured) begin
            plan_reject = 1'b1;
            plan_reason = RSN_UNKNOWN_INSTRUMENT;
          end else if (!table_lane_on) begin
            plan_reject = 1'b1;
            plan_reason = RSN_LANE_DISABLED;
          end else if ((issue_phase == PHASE_CLOSED) || ((issue_phase != PHASE_OPEN) &&
                       ((msg.tif == TIF_IOC) || (msg.tif == TIF_FOK) || msg.post_only))) begin
            plan_reject = 1'b1;
            plan_reason = RSN_PHASE;
          end else if (!msg.market && !issue_in_band) begin
            plan_reject = 1'b1;
            plan_reason = RSN_OUT_OF_BAND;
          end else begin
            plan_lanes[word_lane] = 1'b1;
            plan_cmd.op           = CMD_ADD;
            plan_cmd.match        = issue_phase == PHASE_OPEN;
            plan_cmd.local_instr  = word_local;
            plan_cmd.instrument   = msg.instrument;
            plan_cmd.base         = word_base;
            plan_cmd.ref_price    = word_ref;
            plan_cmd.side         = msg.side;
            plan_cmd.market       = msg.market;
            plan_cmd.tif          = msg.tif;
            plan_cmd.post_only    = msg.post_only;
            plan_cmd.stp          = msg.stp;
            plan_cmd.level        = add_level;
            plan_cmd.quantity     = msg.quantity;
            plan_cmd.display      = msg.display;
            plan_cmd.order_id     = msg_order_id;
          end
        end

        MSG_CANCEL: begin
          if (!order_lane_on) begin
            plan_reject = 1'b1;
            plan_reason = RSN_UNKNOWN_ORDER;
          end else begin
            plan_lanes[msg_order_id.lane] = 1'b1;
            plan_cmd.op                   = CMD_CANCEL;
            plan_cmd.instrument           = msg.instrument;
            plan_cmd.order_id             = msg_order_id;
            plan_cmd.side                 = msg.side;
            plan_cmd.quantity             = msg.quantity;
          end
        end

        MSG_REPLACE: begin
          if (!issue_configured) begin
            plan_reject = 1'b1;
            plan_reason = RSN_UNKNOWN_INSTRUMENT;
          end else if (!table_lane_on) begin
            plan_reject = 1'b1;
            plan_reason = RSN_LANE_DISABLED;
          end else if (word_lane != msg_order_id.lane) begin
            plan_reject = 1'b1;
            plan_reason = RSN_INSTRUMENT_MISMATCH;
          end else if (issue_phase == PHASE_CLOSED) begin
            plan_reject = 1'b1;
            plan_reason = RSN_PHASE;
          end else if (!issue_in_band) begin
            plan_reject = 1'b1;
            plan_reason = RSN_OUT_OF_BAND;
          end else begin
            plan_lanes[word_lane] = 1'b1;
            plan_cmd.op           = CMD_REPLACE;
            plan_cmd.match        = issue_phase == PHASE_OPEN;
            plan_cmd.local_instr  = word_local;
            plan_cmd.instrument   = msg.instrument;
            plan_cmd.base         = word_base;
            plan_cmd.ref_price    = word_ref;
            plan_cmd.post_only    = msg.post_only;
            plan_cmd.stp          = msg.stp;
            plan_cmd.level        = issue_level;
            plan_cmd.quantity     = msg.quantity;
            plan_cmd.order_id     = msg_order_id;
            plan_cmd.side         = msg.side;
          end
        end

        MSG_MASS_CANCEL: begin
          plan_direct_count        = 2'd1;
          plan_event[0].kind       = EVT_MASS_ACK;
          plan_event[0].instrument = '0;
          plan_lanes               = lanes_on;
          plan_cmd.op              = CMD_MASS_CANCEL;
          plan_cmd.mass_scope      = msg.scope;
          plan_cmd.mass_target     = msg_target(msg);
        end

        MSG_CONTROL: begin
          case (msg.action)
            CTL_SET_PHASE: begin
              if (msg.scope) begin
                plan_walk         = 1'b1;
                plan_direct_count = 2'd1;
                plan_lanes        = lanes_on;
              end else if (!issue_configured) begin
                plan_reject = 1'b1;
                plan_reason = RSN_UNKNOWN_INSTRUMENT;
              end else if (!table_lane_on) begin
                plan_reject = 1'b1;
                plan_reason = RSN_LANE_DISABLED;
              end else begin
                plan_direct_count = 2'd2;
                plan_event[0].kind = EVT_CONTROL_ACK;
                plan_event[0].last = 1'b0;
                plan_event[1].kind = EVT_PHASE;
                plan_event[1].phase = msg.phase;
                plan_lanes = lanes_on;
                plan_cmd = '0;
                plan_cmd.op = CMD_END;
                plan_cmd.last = 1'b1;
                plan_phase_update = 1'b1;

                // The owning lane's end mark is an uncross on entry to OPEN,
                // and a phase command when an instrument in a relation leaves it
                plan_special_cmd.last = 1'b1;
                plan_special_cmd.local_instr = word_local;
                plan_special_cmd.instrument = msg.instrument;
                plan_special_cmd.base = word_base;
                if ((issue_phase != PHASE_OPEN) && (msg.phase == PHASE_OPEN)) begin
                  plan_special = 1'b1;
                  plan_special_cmd.op = CMD_UNCROSS;
                  plan_special_cmd.match = 1'b1;
                  plan_special_cmd.ref_price = word_ref;
                end else if ((issue_phase == PHASE_OPEN) && (msg.phase != PHASE_OPEN) &&
                             word_related) begin
                  plan_special = 1'b1;
                  plan_special_cmd.op = CMD_PHASE;
                end
              end
            end
            CTL_SET_REFERENCE: begin
              if (!issue_configured) begin
                plan_reject = 1'b1;
                plan_reason = RSN_UNKNOWN_INSTRUMENT;
              end else if (!table_lane_on) begin
                plan_reject = 1'b1;
                plan_reason = RSN_LANE_DISABLED;
              end else begin
                plan_direct_count   = 2'd2;
                plan_event[0].kind  = EVT_CONTROL_ACK;
                plan_event[0].last  = 1'b0;
                plan_event[1].kind  = EVT_REFERENCE;
                plan_event[1].price = msg.price;
                plan_ref_update     = 1'b1;
              end
            end
            CTL_KILL_SESSION: begin
              plan_direct_count    = 2'd1;
              plan_event[0].kind   = EVT_CONTROL_ACK;
              plan_lanes           = lanes_on;
              plan_cmd.op          = CMD_MASS_CANCEL;
              plan_cmd.mass_scope  = SCOPE_SESSION;
              plan_cmd.mass_target = msg_target(msg);
              plan_cmd.kill        = 1'b1;
            end
            default: begin
              plan_reject = 1'b1;
              plan_reason = RSN_BAD_FIELD;
            end
          endcase
        end

        default: begin
          plan_reject = 1'b1;
          plan_reason = RSN_UNKNOWN_TYPE;
        end

      endcase
    end

    // Rejects answer on the direct path only
    if (plan_reject) begin
      plan_direct_count        = 2'd1;
      plan_lanes               = '0;
      plan_event[0]            = '0;
      plan_event[0].kind       = EVT_REJECT;
      plan_event[0].last       = 1'b1;
      plan_event[0].reason     = plan_reason;
      plan_event[0].side       = msg.side;
      plan_event[0].instrument = msg.instrument;
      plan_event[0].session    = msg.session;
      plan_event[0].order_id   = msg_order_id;
      plan_event[0].quantity   = TOTAL_W'(msg.quantity);
      plan_event[0].client_id  = msg.client_id;
    end
  end

endmodule
