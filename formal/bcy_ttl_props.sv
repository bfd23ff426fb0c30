// ============================================================================
// bcy_ttl_props.sv : TTL events land in issue order
// ============================================================================

module bcy_ttl_props
  import bcy_pkg::*;
#(
    parameter int unsigned FIRST = 0,
    parameter int unsigned COUNT = N_TTL
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_abort,
    input logic                      i_accept,
    input ttl_evt_t                  i_evt,
    input logic     [N_TTL-1:0]      i_write,
    input logic     [N_TTL-1:0][1:0] i_tail,
    input logic     [N_TTL-1:0][3:0] i_pop,
    input logic     [N_TTL-1:0]      i_ttl
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned SEQ_W = 3;
  localparam int unsigned FLIGHT_DEPTH = 4;

  for (genvar g = 0; g < COUNT; g++) begin : g_channel
    localparam int unsigned C = FIRST + g;

    // ========================================================================
    // Issue numbers
    // ========================================================================

    // Each event accepted for this channel gets the next issue number. It
    // waits in a list until it is written into a queue slot, and the slot
    // then carries the number and the level.
    logic                                         issue;
    logic [                 SEQ_W-1:0]            issue_seq_r;
    logic [          FLIGHT_DEPTH-1:0][SEQ_W-1:0] flight_seq_r;
    logic [          FLIGHT_DEPTH-1:0]            flight_level_r;
    logic [$clog2(FLIGHT_DEPTH+1)-1:0]            flight_count_r;
    logic [           QUEUE_DEPTH-1:0][SEQ_W-1:0] slot_seq_r;
    logic [           QUEUE_DEPTH-1:0]            slot_level_r;
    logic [                 SEQ_W-1:0]            next_seq_r;
    logic                                         level_due_r;
    logic                                         level_r;

    logic [                       2:0]            pops;
    logic                                         out_of_order;
    logic                                         write_unissued;
    logic                                         last_level;

    assign issue = i_accept && (i_evt.channel == TTL_W'(C));

    always_comb begin
      pops         = 3'($countones(i_pop[C]));
      out_of_order = 1'b0;
      last_level   = 1'b0;
      for (int s = 0; s < QUEUE_DEPTH; s++) begin
        if (i_pop[C][s]) begin
          // Popped numbers must be exactly the next ones still to land
          if (3'(slot_seq_r[s] - next_seq_r) >= pops) begin
            out_of_order = 1'b1;
          end
          if (3'(slot_seq_r[s] - next_seq_r) == pops - 1'b1) begin
            last_level = slot_level_r[s];
          end
        end
      end
      write_unissued = i_write[C] && (flight_count_r == '0);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_abort) begin
        issue_seq_r    <= '0;
        next_seq_r     <= '0;
        flight_count_r <= '0;
        level_due_r    <= 1'b0;
      end else begin
        if (issue) begin
          issue_seq_r <= issue_seq_r + 1'b1;
        end

        // Issue list, oldest at index 0
        begin
          logic [          FLIGHT_DEPTH-1:0][SEQ_W-1:0] seq;
          logic [          FLIGHT_DEPTH-1:0]            level;
          logic [$clog2(FLIGHT_DEPTH+1)-1:0]            count;
          seq   = flight_seq_r;
          level = flight_level_r;
          count = flight_count_r;
          if (i_write[C] && (count != '0)) begin
            for (int i = 0; i < FLIGHT_DEPTH - 1; i++) begin
              seq[i]   = seq[i+1];
              level[i] = level[i+1];
            end
            count = count - 1'b1;
          end
          if (issue && (32'(count) < FLIGHT_DEPTH)) begin
            seq[count]   = issue_seq_r;
            level[count] = i_evt.level;
            count        = count + 1'b1;
          end
          flight_seq_r   <= seq;
          flight_level_r <= level;
          flight_count_r <= count;
        end

        next_seq_r  <= next_seq_r + SEQ_W'(pops);
        level_due_r <= |i_pop[C];
        level_r     <= last_level;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_write[C]) begin
        slot_seq_r[i_tail[C]]   <= flight_seq_r[0];
        slot_level_r[i_tail[C]] <= flight_level_r[0];
      end
    end

    // ========================================================================
    // Properties
    // ========================================================================

`ifdef FORMAL
    a_issue_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) !out_of_order);

    a_written_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) !write_unissued);

    a_last_level_shows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
        !level_due_r || (i_ttl[C] == level_r));
`else
    a_issue_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) !out_of_order);

    a_written_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_write[C] |->
        flight_count_r != '0);

    a_last_level_shows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
        level_due_r |-> i_ttl[C] == level_r);
`endif
  end

endmodule

`ifdef FORMAL
bind bcy_ttl bcy_ttl_props #(
    .FIRST(`BCY_TTL_WATCH),
    .COUNT(1)
) u_ttl_props (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_abort (i_abort),
    .i_accept(accept),
    .i_evt   (i_evt),
    .i_write (write),
    .i_tail  (tail_r),
    .i_pop   (pop),
    .i_ttl   (o_ttl)
);
`else
bind bcy_ttl bcy_ttl_props u_ttl_props (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_abort (i_abort),
    .i_accept(accept),
    .i_evt   (i_evt),
    .i_write (write),
    .i_tail  (tail_r),
    .i_pop   (pop),
    .i_ttl   (o_ttl)
);
`endif
