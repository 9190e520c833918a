// Step sequencer: groups of entries of T and of P, and the copy of P into W between terms.
module kt_sme_step_seq
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic           [               1:0] slot_full,
    input  kt_step_slot_t                       slot_info     [2],
    input  logic           [               1:0] buf_busy,
    input  logic           [    StepCountW-1:0] rows_done,          // complete rows of R'
    input  logic                                term_event,
    input  logic                                term_event_buffer,
    input  logic                                mac_grant,
    output logic                                mac_want,
    output logic                                issue,
    output logic                                read,               // operands of group read
    output logic                                start,
    output logic                                start_slot,
    output logic                                start_buf,
    output kt_step_seq_e                        state,
    output logic                                comp_slot,
    output logic                                comp_buf,
    output logic           [               4:0] comp_layers,        // of the request in compute
    output logic           [      KtTermsW-1:0] comp_terms,
    output logic           [      KtTermsW-1:0] term,
    output logic                                early,              // first group read at start
    output kt_step_group_t                      read_group,
    output logic                                release_valid,
    output logic                                release_slot,
    output logic                                pass_start,         // row 0 of P read
    output logic                                pass_read,
    output logic           [    StepCountW-1:0] pass_row
);

  localparam int CountW = StepCountW;
  localparam int PassLatency = 2;

  logic [1:0] pass_wait;
  kt_step_group_t group;
  logic group_last;
  logic group_want;

  // A request starts from idle, or with the read of the previous request's
  // last group, so that the array sees no gap between requests.
  logic final_read;

  assign final_read = state == SeqTerm && read && group_last && term == comp_terms;
  assign start_slot = (state == SeqIdle) ? comp_slot : !comp_slot;
  assign start_buf = (state == SeqIdle) ? comp_buf : !comp_buf;
  assign start = (state == SeqIdle || final_read) && slot_full[start_slot] && !buf_busy[start_buf];

  // The copy of P into W reads row 0 as the last term's event arrives.
  assign pass_start = state == SeqWaitTerm && term_event && term_event_buffer == comp_buf;
  assign pass_read = pass_start || state == SeqPass;

  // GROUPS OF ENTRIES
  // Four entries per cycle, or eight up to U = 8: every (i, j) of T, or
  // i <= j of P. Rows run alternately forward and backward, so the columns
  // of a group lie within four consecutive indices where it changes rows,
  // which the bank layout of the operand matrices needs. The group in read
  // is kept in registers, and the next one is planned from its end
  // (plan_group).

  assign group_last = group.last;

  // READ AND ISSUE
  // A group reads its operands once the stage behind it is free or issues
  // in the same cycle. Its data wait in the RAM outputs until the array
  // takes them, and the array serves the equalization too.
  logic staged;

  // A request of four layers or more reads its first group from idle in
  // the cycle it starts. That group reads rows of Z below U - 1 only, and
  // row U - 1 is written in that cycle.
  kt_step_group_t first_group;

  // The second group of T starts after four entries above U = 8 and after
  // eight below, which is (8 div U, 8 mod U) from U = 4 on.
  logic [CountW-1:0] second_row;
  logic [CountW-1:0] second_col;

  always_comb begin
    second_row = CountW'(1);
    second_col = '0;
    case (slot_info[comp_slot].layers)
      5'd4: second_row = CountW'(2);
      5'd5: second_col = CountW'(3);
      5'd6: second_col = CountW'(2);
      5'd7: second_col = CountW'(1);
      5'd8: second_col = '0;
      default: begin
        second_row = '0;
        second_col = CountW'(ArrayLanes);
      end
    endcase
  end

  assign first_group = plan_group('0, '0, slot_info[comp_slot].layers, 1'b1);
  assign early = state == SeqIdle && slot_full[comp_slot] && !buf_busy[comp_buf]
      && slot_info[comp_slot].layers >= 5'd4 && (!staged || issue);
  assign read_group = early ? first_group : group;
  assign group_want = state == SeqResidual
      || (state == SeqTerm && (term != KtTermsW'(1) || group.need_row < rows_done));
  assign read = early || (group_want && (!staged || issue));
  assign mac_want = staged;
  assign issue = mac_want && mac_grant;
  assign release_valid = final_read;
  assign release_slot = comp_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged <= 1'b0;
    end else if (read) begin
      staged <= 1'b1;
    end else if (issue) begin
      staged <= 1'b0;
    end
  end

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SeqIdle;
      comp_slot <= 1'b0;
      comp_buf <= 1'b0;
      comp_layers <= '0;
      comp_terms <= '0;
      group <= '0;
      term <= KtTermsW'(1);
      pass_row <= '0;
      pass_wait <= '0;
    end else begin
      case (state)
        SeqIdle: begin
          if (start) begin
            state <= SeqResidual;
            comp_layers <= slot_info[comp_slot].layers;
            comp_terms <= slot_info[comp_slot].terms;
            group <= early ? plan_group(second_row, second_col, slot_info[comp_slot].layers, 1'b1)
                           : first_group;
          end
        end
        SeqResidual: begin
          if (read) begin
            group <= plan_group(group.next_row, group.next_col, comp_layers, 1'b1);
            if (group_last) begin
              state <= SeqTerm;
              group <= plan_group('0, '0, comp_layers, 1'b0);
              term <= KtTermsW'(1);
            end
          end
        end
        SeqTerm: begin
          if (read) begin
            group <= plan_group(group.next_row, group.next_col, comp_layers, 1'b0);
            if (final_read) begin
              state <= SeqIdle;
              comp_slot <= !comp_slot;
              comp_buf <= !comp_buf;
              if (start) begin
                state <= SeqResidual;
                comp_layers <= slot_info[start_slot].layers;
                comp_terms <= slot_info[start_slot].terms;
                group <= plan_group('0, '0, slot_info[start_slot].layers, 1'b1);
              end
            end else if (group_last) begin
              state <= SeqWaitTerm;
              pass_row <= '0;
            end
          end
        end
        SeqWaitTerm: begin
          if (pass_start) begin
            state <= (comp_layers == 5'd1) ? SeqPassWait : SeqPass;
            pass_row <= CountW'(1);
            pass_wait <= '0;
          end
        end
        SeqPass: begin
          pass_row <= pass_row + 1'b1;
          if (pass_row + 1'b1 == CountW'(comp_layers)) begin
            state <= SeqPassWait;
            pass_wait <= '0;
          end
        end
        SeqPassWait: begin
          pass_wait <= pass_wait + 1'b1;
          if (pass_wait == 2'(PassLatency - 1)) begin
            state <= SeqTerm;
            term <= term + 1'b1;
            group <= plan_group('0, '0, comp_layers, 1'b0);
          end
        end
        default: state <= SeqIdle;
      endcase
    end
  end

endmodule
