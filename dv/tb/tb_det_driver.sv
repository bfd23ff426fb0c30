// ============================================================================
// tb_det_driver.sv : detector pulses and trigger from the case
// ============================================================================

`timescale 1ps / 1ps

module tb_det_driver
  import bcy_pkg::*;
  import tb_pkg::*;
(
    output logic [N_DET-1:0] o_det,
    output logic             o_trigger
);

  // ==========================================================================
  // Pulse lists
  // ==========================================================================

  localparam int unsigned N_CHANNELS = N_DET + 1;
  localparam int unsigned TRIGGER = N_DET;

  typedef struct {
    longint unsigned rise_ps;
    longint unsigned fall_ps;
  } pulse_t;

  pulse_t                       pulses[N_CHANNELS] [$];
  int unsigned                  epoch;
  longint unsigned              origin;
  int unsigned                  sent  [N_CHANNELS];

  logic        [N_CHANNELS-1:0] level;

  assign o_det     = level[N_DET-1:0];
  assign o_trigger = level[TRIGGER];

  initial begin
    level = '0;
    epoch = 0;
    origin = 0;
    foreach (sent[c]) begin
      sent[c] = 0;
    end
  end

  // Add one pulse of the case, with edge times counted from origin_ps, the
  // start of tick 0
  function automatic void add(input int channel, input longint rise_ps, input longint fall_ps,
                              input longint unsigned origin_ps);
    pulse_t pulse;
    if (channel < 0 || channel >= N_CHANNELS || rise_ps < 0 || fall_ps <= rise_ps) begin
      fail($sformatf(
           "case pulse on channel %0d from %0d ps to %0d ps is malformed",
           channel,
           rise_ps,
           fall_ps
           ));
      return;
    end
    origin        = origin_ps;
    pulse.rise_ps = origin_ps + longint'(rise_ps);
    pulse.fall_ps = origin_ps + longint'(fall_ps);
    pulses[channel].push_back(pulse);
  endfunction

  // Sort each channel and check widths and gaps
  function automatic void prepare();
    for (int c = 0; c < N_CHANNELS; c++) begin
      pulses[c].sort() with (item.rise_ps);
      for (int i = 0; i < pulses[c].size(); i++) begin
        longint unsigned phase;
        phase = (pulses[c][i].rise_ps - origin) % CLK_PERIOD_PS;
        if (pulses[c][i].fall_ps - pulses[c][i].rise_ps < MIN_PULSE_PS) begin
          fail($sformatf("case pulse on channel %0d narrower than 4 ns", c));
        end
        if (i > 0 && pulses[c][i].rise_ps < pulses[c][i-1].fall_ps + MIN_PULSE_PS) begin
          fail($sformatf("case pulses on channel %0d closer than 4 ns", c));
        end
        if (phase < EDGE_MARGIN_PS || phase > CLK_PERIOD_PS - EDGE_MARGIN_PS) begin
          fail($sformatf(
               "case pulse on channel %0d rises %0d ps into its cycle, within %0d ps of a clock edge",
               c,
               phase,
               EDGE_MARGIN_PS
               ));
        end
      end
    end
  endfunction

  // ==========================================================================
  // Drive
  // ==========================================================================

  task automatic drive_channel(input int channel, input int unsigned my_epoch);
    for (int i = 0; i < pulses[channel].size(); i++) begin
      if (pulses[channel][i].rise_ps > longint'($time)) begin
        #(pulses[channel][i].rise_ps - longint'($time));
      end
      if (epoch != my_epoch) begin
        return;
      end
      level[channel] = 1'b1;
      #(pulses[channel][i].fall_ps - longint'($time));
      if (epoch != my_epoch) begin
        return;
      end
      level[channel] = 1'b0;
      sent[channel]++;
    end
  endtask

  task automatic start();
    int unsigned my_epoch;
    my_epoch = epoch;
    for (int c = 0; c < N_CHANNELS; c++) begin
      automatic int channel = c;
      fork
        drive_channel(channel, my_epoch);
      join_none
    end
  endtask

  // Forget every pulse and end the drivers, for a reset
  function automatic void stop();
    epoch++;
    level = '0;
    for (int c = 0; c < N_CHANNELS; c++) begin
      pulses[c].delete();
      sent[c] = 0;
    end
  endfunction

  function automatic longint unsigned total_sent();
    longint unsigned total;
    total = 0;
    foreach (sent[c]) begin
      total += longint'(sent[c]);
    end
    return total;
  endfunction

endmodule
