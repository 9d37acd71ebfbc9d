// Initialization sequencer

module mzp_ctrl_init #(
    parameter int unsigned NUM_UNITS = 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [NUM_UNITS-1:0] unit_init_done,
    output logic                 init_start,
    output logic                 run,
    output logic                 done_evt
);

  typedef enum logic [1:0] {
    INIT_START,
    INIT_PULSE,
    INIT_WAIT,
    INIT_RUN
  } init_state_e;

  init_state_e state;

  // Start every RAM, then wait for all of them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= INIT_START;
      init_start <= 1'b0;
      run        <= 1'b0;
      done_evt   <= 1'b0;
    end else begin
      init_start <= 1'b0;
      done_evt   <= 1'b0;
      case (state)
        INIT_START: begin
          state      <= INIT_PULSE;
          init_start <= 1'b1;
        end

        // Skip the pulse cycle, in which a unit's done flag may still be stale
        INIT_PULSE: state <= INIT_WAIT;

        INIT_WAIT: begin
          if (&unit_init_done) begin
            state    <= INIT_RUN;
            run      <= 1'b1;
            done_evt <= 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

  // Assertions
  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n) init_start |-> state == INIT_PULSE);
  a_run_stays :
  assert property (@(posedge clk) disable iff (!rst_n) run |=> run);
  a_run_in_state :
  assert property (@(posedge clk) disable iff (!rst_n) run == (state == INIT_RUN));
  a_done_with_run :
  assert property (@(posedge clk) disable iff (!rst_n) done_evt |-> run && !$past(run));

endmodule
