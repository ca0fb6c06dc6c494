// Completion table of the protocol engine: the actions of a completion class and its snoop outcome.

`include "mhn_defs.vh"

module mhn_proto_actions (
    input  wire [  `MHN_PE_CLASS_W-1:0] completion_class,
    input  wire [        `MHN_ST_W-1:0] grant,
    input  wire                         data,
    input  wire                         dirty,
    input  wire                         forwarded,
    input  wire                         lost,
    input  wire                         partial,
    input  wire                         pull,
    output wire [`MHN_PE_ACTIONS_W-1:0] actions
);

  /* verilator lint_off UNUSEDPARAM */  // CL_NONE is the engine's reset class and has no actions
  `include "mhn_proto_classes.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam integer ACTIONS_W = `MHN_PE_ACTIONS_W;

  function [ACTIONS_W-1:0] table_actions;
    input [CL_W-1:0] f_class;
    input [`MHN_ST_W-1:0] f_grant;
    input f_data;
    input f_dirty;
    input f_forwarded;
    input f_lost;
    input f_partial;
    input f_pull;
    reg f_send_data;
    reg f_read;
    reg f_memory_write;
    reg f_poison;
    reg [`MHN_ST_W-1:0] f_granted;
    reg f_response_valid;
    reg [`MHN_RSP_OP_W-1:0] f_response_opcode;
    reg [`MHN_ST_W-1:0] f_response_state;
    reg f_followup_valid;
    reg [`MHN_RSP_OP_W-1:0] f_followup_opcode;
    reg [1:0] f_followup_condition;
    begin
      f_send_data          = 1'b0;
      f_read               = 1'b0;
      f_memory_write       = 1'b0;
      f_poison             = f_lost;
      f_granted            = f_grant;
      f_response_valid     = 1'b0;
      f_response_opcode    = `MHN_RSP_COMP;
      f_response_state     = `MHN_ST_I;
      f_followup_valid     = 1'b0;
      f_followup_opcode    = `MHN_RSP_COMP;
      f_followup_condition = `MHN_FU_NOW;
      case (f_class)
        CL_READ_SH, CL_READ_ONCE, CL_READ_OMI, CL_READ_UQ: begin
          if (f_forwarded) begin
            // the owner sent clean data to the requester and its dirty copy home
            f_memory_write = f_dirty & (f_class != CL_READ_UQ) & (f_class != CL_READ_OMI);
          end else if (f_data & ~f_lost) begin
            f_send_data = 1'b1;
            if (f_class == CL_READ_UQ) begin
              f_granted = f_dirty ? `MHN_ST_UC_PD : `MHN_ST_UC;
            end else begin
              f_memory_write = f_dirty & (f_class != CL_READ_OMI);
            end
          end else begin
            // partial dirty data is merged under memory data in the line and
            // posted now with its own byte strobes, so memory gets it first
            f_read = 1'b1;
            if (f_class == CL_READ_UQ) begin
              f_granted = f_partial ? `MHN_ST_UC_PD : f_grant;
            end else begin
              f_memory_write = f_partial & (f_class != CL_READ_OMI);
            end
          end
        end
        CL_MRU_DL: begin
          f_response_valid = 1'b1;
          f_response_state = f_dirty ? `MHN_ST_UC_PD : `MHN_ST_UC;
        end
        CL_CU: begin
          f_memory_write   = f_dirty | f_partial;
          f_response_valid = 1'b1;
          f_response_state = `MHN_ST_UC;
        end
        CL_MU: begin
          f_poison         = 1'b0;
          f_response_valid = 1'b1;
          f_response_state = `MHN_ST_UC;
        end
        CL_CS: begin
          f_memory_write       = f_dirty | f_partial;
          f_followup_valid     = 1'b1;
          f_followup_condition = `MHN_FU_POSTED;
        end
        CL_CSP: begin
          f_memory_write       = f_dirty | f_partial;
          f_followup_valid     = 1'b1;
          f_followup_condition = `MHN_FU_B;
        end
        CL_CSPS: begin
          f_memory_write       = f_dirty | f_partial;
          f_response_valid     = 1'b1;
          f_followup_valid     = 1'b1;
          f_followup_opcode    = `MHN_RSP_PERSIST;
          f_followup_condition = `MHN_FU_B;
        end
        CL_MI: begin
          f_poison    = 1'b0;
          f_response_valid = 1'b1;
        end
        CL_EVICT: begin
          f_response_valid = 1'b1;
        end
        CL_WU: begin
          f_followup_valid    = 1'b1;
          f_followup_condition = `MHN_FU_POSTED;
        end
        CL_WU_STASH: begin
          // a pulled offer sends Comp with the stashee's data instead
          f_followup_valid    = ~f_pull;
          f_followup_condition = `MHN_FU_POSTED;
        end
        CL_WU_PULL: begin
          // the tracker sends the line itself when it is already whole
          f_read = 1'b1;
        end
        CL_ATOMIC: begin
          f_read = ~f_data | f_lost;
        end
        CL_BI: begin
          f_memory_write = f_dirty | f_partial;
        end
        default: begin
        end
      endcase
      table_actions = {
        f_send_data,
        f_read,
        f_memory_write,
        f_poison,
        f_granted,
        f_response_valid,
        f_response_opcode,
        f_response_state,
        f_followup_valid,
        f_followup_opcode,
        f_followup_condition
      };
    end
  endfunction

  assign actions = table_actions(
      completion_class, grant, data, dirty, forwarded, lost, partial, pull
  );

endmodule
