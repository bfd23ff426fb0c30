// ============================================================================
// bcy_top.sv : Boracay-ISS ion shuttling sequencer top level
// ============================================================================

module bcy_top
  import bcy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite register slave
    input  logic                  i_s_awvalid,
    output logic                  o_s_awready,
    input  logic [REG_ADDR_W-1:0] i_s_awaddr,
    input  logic [AXI_PROT_W-1:0] i_s_awprot,
    input  logic                  i_s_wvalid,
    output logic                  o_s_wready,
    input  logic [REG_DATA_W-1:0] i_s_wdata,
    input  logic [REG_STRB_W-1:0] i_s_wstrb,
    output logic                  o_s_bvalid,
    input  logic                  i_s_bready,
    output logic [AXI_RESP_W-1:0] o_s_bresp,
    input  logic                  i_s_arvalid,
    output logic                  o_s_arready,
    input  logic [REG_ADDR_W-1:0] i_s_araddr,
    input  logic [AXI_PROT_W-1:0] i_s_arprot,
    output logic                  o_s_rvalid,
    input  logic                  i_s_rready,
    output logic [REG_DATA_W-1:0] o_s_rdata,
    output logic [AXI_RESP_W-1:0] o_s_rresp,

    // AXI4 read master into host memory
    output logic                   o_m_arvalid,
    input  logic                   i_m_arready,
    output logic [ AXI_ADDR_W-1:0] o_m_araddr,
    output logic [  AXI_LEN_W-1:0] o_m_arlen,
    output logic [ AXI_SIZE_W-1:0] o_m_arsize,
    output logic [AXI_BURST_W-1:0] o_m_arburst,
    output logic [   AXI_ID_W-1:0] o_m_arid,
    output logic [AXI_CACHE_W-1:0] o_m_arcache,
    output logic [ AXI_PROT_W-1:0] o_m_arprot,
    input  logic                   i_m_rvalid,
    output logic                   o_m_rready,
    input  logic [     WORD_W-1:0] i_m_rdata,
    input  logic [ AXI_RESP_W-1:0] i_m_rresp,
    input  logic                   i_m_rlast,
    input  logic [   AXI_ID_W-1:0] i_m_rid,

    // Detectors and trigger (asynchronous)
    input logic [N_DET-1:0] i_det,
    input logic             i_trigger,

    // DAC streams
    output logic [N_STREAMS-1:0]                 o_dac_valid,
    input  logic [N_STREAMS-1:0]                 i_dac_ready,
    output logic [N_STREAMS-1:0][DAC_DATA_W-1:0] o_dac_data,
    output logic [N_STREAMS-1:0][    BEAT_W-1:0] o_dac_pair,
    output logic                                 o_dac_update,

    // TTL outputs and interrupt
    output logic [N_TTL-1:0] o_ttl,
    output logic             o_irq,

    // Camera records
    input  logic     i_cam_clk,
    input  logic     i_cam_rst_n,
    input  logic     i_cam_valid,
    output logic     o_cam_ready,
    input  cam_rec_t i_cam_data
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  frame_time_t                                             frame_time;
  tick_t                                                   tick_ahead;
  tbl_wr_t                                                 tbl_wr;
  logic                                                    bank;
  logic                                                    stage_bank;
  logic         [ N_TABLE_BANKS-1:0]                       bank_ref;
  logic                                                    cal_valid;

  // Sequencer control
  logic                                                    seq_run;
  pc_t                                                     seq_start_pc;
  logic                                                    seq_halt;
  logic                                                    seq_halted;
  logic                                                    tick_load;
  tick_t                                                   tick_load_value;
  pc_t                                                     seq_pc;
  logic                                                    seq_irq;
  logic         [ EVENT_COUNT_W-1:0]                       seq_late_count;

  // Sequencer commands
  logic                                                    lane_cmd_valid;
  lane_cmd_t                                               lane_cmd;
  logic                                                    lane_cmd_ready;
  logic                                                    win_cmd_valid;
  win_cmd_t                                                win_cmd;
  logic                                                    win_cmd_ready;
  logic                                                    ttl_evt_valid;
  ttl_evt_t                                                ttl_evt;
  logic                                                    ttl_evt_ready;
  logic                                                    pend_valid;
  logic         [         DET_W-1:0]                       pend_channel;
  win_num_t                                                pend_window;

  // Lane control
  logic         [       N_LANES-1:0]                       traj_stage_valid;
  logic         [       N_LANES-1:0]                       traj_stage_cand;
  traj_start_t  [       N_LANES-1:0]                       traj_stage;
  logic         [       N_LANES-1:0]                       traj_stage_done;
  logic         [       N_LANES-1:0]                       lane_go;
  logic         [       N_LANES-1:0]                       lane_go_cand;
  logic         [       N_LANES-1:0]                       traj_set_valid;
  pos_t         [       N_LANES-1:0]                       traj_set_pos;
  logic         [       N_LANES-1:0]                       traj_done;
  logic         [       N_LANES-1:0]                       loc_stage_valid;
  logic         [       N_LANES-1:0]                       loc_stage_cand;
  grid_t        [       N_LANES-1:0]                       loc_stage_grid;
  pos_t         [       N_LANES-1:0]                       loc_stage_pos;
  logic         [       N_LANES-1:0]                       loc_stage_done;
  logic         [       N_LANES-1:0]                       loc_stage_outside;
  lane_ctx_t    [       N_LANES-1:0]                       lane_ctx;
  owner_t       [        N_ELEC-1:0]                       owner;
  lane_state_e  [       N_LANES-1:0]                       lane_state;

  // Lane positions
  logic         [       N_LANES-1:0]                       pos_next_valid;
  pos_t         [       N_LANES-1:0]                       pos_next;
  pos_t         [       N_LANES-1:0]                       pos;
  pos_t         [       N_LANES-1:0]                       vel;
  loc_t         [       N_LANES-1:0]                       loc;

  // Frame datapath
  htag_t        [       N_PIPES-1:0]                       htag;
  hslot_t       [       N_PIPES-1:0]                       hslot;
  pslot_t       [       N_PIPES-1:0]                       pslot;
  logic                                                    dac_restart;
  code_t        [        N_ELEC-1:0]                       applied;
  logic                                                    underrun;
  logic                                                    ramp_done;
  logic                                                    clamp_clear;
  logic         [        N_ELEC-1:0]                       clamp_sticky;
  logic         [ EVENT_COUNT_W-1:0]                       clamp_count;

  // Readout and feedback
  zone_cfg_t    [         N_DET-1:0]                       zone_cfg;
  ttl_cfg_t     [         N_TTL-1:0]                       ttl_cfg;
  logic         [ABORT_ENABLE_W-1:0]                       abort_enable;
  zone_count_t  [         N_DET-1:0]                       zone_count;
  logic         [         N_DET-1:0]                       dec_valid;
  result_t      [         N_DET-1:0]                       dec;
  result_t      [         N_DET-1:0][  N_RESULT_SLOTS-1:0] results;
  logic         [         N_DET-1:0]                       bcast_valid;
  result_t      [         N_DET-1:0]                       bcast;
  logic                                                    result_pop;
  logic                                                    result_head_valid;
  result_rec_t                                             result_head;
  logic         [ QUEUE_COUNT_W-1:0]                       result_count;
  logic         [ QUEUE_COUNT_W-1:0]                       result_drops;
  logic                                                    fault_pop;
  logic                                                    fault_head_valid;
  fault_rec_t                                              fault_head;
  logic         [ EVENT_COUNT_W-1:0]                       fault_drops;
  logic         [ QUEUE_COUNT_W-1:0]                       fault_count;
  logic         [ EVENT_COUNT_W-1:0]                       ttl_late_count;
  logic         [ ACQ_TIMEOUT_W-1:0]                       acquire_timeout;
  logic                                                    late_start_enable;
  logic         [ EVENT_COUNT_W-1:0]                       late_start_count;

  // Abort
  logic                                                    abort_req_reg;
  logic                                                    abort_req_seq;
  logic                                                    abort_clear_req;
  logic                                                    abort;
  logic                                                    abort_done;
  logic                                                    abort_clear;

  // Faults
  logic         [   N_FAULT_SRC-1:0]                       fault_valid;
  fault_t       [   N_FAULT_SRC-1:0]                       fault;
  logic         [   N_FAULT_SRC-1:0]                       fault_ready;
  logic         [   N_FAULT_SRC-1:0][FAULT_SRC_DROP_W-1:0] fault_src_drops;

  // ==========================================================================
  // Camera correction
  // ==========================================================================

  pos_t         [       N_LANES-1:0]                       cam_trim;
  logic         [       N_LANES-1:0]                       cam_trim_differs;
  logic         [       N_LANES-1:0]                       cam_lane_correctable;
  logic         [       N_LANES-1:0]                       cam_lane_correcting;
  logic         [       N_LANES-1:0]                       cam_lane_step;
  logic         [       N_LANES-1:0]                       cam_lane_play_done;
  logic         [       N_LANES-1:0]                       cam_lane_leave;
  logic         [       N_LANES-1:0]                       cam_lane_clear;
  logic                                                    cam_split_valid;
  lane_t                                                   cam_split_from;
  lane_t                                                   cam_split_to;

  logic         [        GAIN_W-1:0]                       cam_gain;
  pos_t                                                    cam_err_max;
  pos_t                                                    cam_trim_max;
  pos_t                                                    cam_trim_step;
  logic                                                    cam_target_wr_valid;
  lane_t                                                   cam_target_wr_lane;
  pos_t                                                    cam_target_wr_value;
  pos_t         [       N_LANES-1:0]                       cam_target;
  logic         [ EVENT_COUNT_W-1:0]                       cam_stray_count;
  logic         [ EVENT_COUNT_W-1:0]                       cam_drop_count;
  logic                                                    cam_win_valid;
  cam_win_t                                                cam_win;
  logic                                                    cam_win_ready;
  logic                                                    cam_pend_valid;
  lane_t                                                   cam_pend_lane;
  win_num_t                                                cam_pend_window;
  win_num_t     [       N_LANES-1:0][  N_RESULT_SLOTS-1:0] cam_windows;
  cam_outcome_e [       N_LANES-1:0][  N_RESULT_SLOTS-1:0] cam_outcomes;
  logic                                                    cam_result_valid;
  cam_result_t                                             cam_result;
  logic                                                    cam_fault_valid;
  fault_t                                                  cam_fault;
  logic                                                    cam_fault_ready;
  logic                                                    result_head_source;

  // ==========================================================================
  // Registers and DMA
  // ==========================================================================

  bcy_regs u_regs (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_time               (frame_time),
      .i_s_awvalid          (i_s_awvalid),
      .o_s_awready          (o_s_awready),
      .i_s_awaddr           (i_s_awaddr),
      .i_s_awprot           (i_s_awprot),
      .i_s_wvalid           (i_s_wvalid),
      .o_s_wready           (o_s_wready),
      .i_s_wdata            (i_s_wdata),
      .i_s_wstrb            (i_s_wstrb),
      .o_s_bvalid           (o_s_bvalid),
      .i_s_bready           (i_s_bready),
      .o_s_bresp            (o_s_bresp),
      .i_s_arvalid          (i_s_arvalid),
      .o_s_arready          (o_s_arready),
      .i_s_araddr           (i_s_araddr),
      .i_s_arprot           (i_s_arprot),
      .o_s_rvalid           (o_s_rvalid),
      .i_s_rready           (i_s_rready),
      .o_s_rdata            (o_s_rdata),
      .o_s_rresp            (o_s_rresp),
      .o_m_arvalid          (o_m_arvalid),
      .i_m_arready          (i_m_arready),
      .o_m_araddr           (o_m_araddr),
      .o_m_arlen            (o_m_arlen),
      .o_m_arsize           (o_m_arsize),
      .o_m_arburst          (o_m_arburst),
      .o_m_arid             (o_m_arid),
      .o_m_arcache          (o_m_arcache),
      .o_m_arprot           (o_m_arprot),
      .i_m_rvalid           (i_m_rvalid),
      .o_m_rready           (o_m_rready),
      .i_m_rdata            (i_m_rdata),
      .i_m_rresp            (i_m_rresp),
      .i_m_rlast            (i_m_rlast),
      .i_m_rid              (i_m_rid),
      .o_tbl_wr             (tbl_wr),
      .o_bank               (bank),
      .o_stage_bank         (stage_bank),
      .i_bank_ref           (bank_ref),
      .o_cal_valid          (cal_valid),
      .o_seq_run            (seq_run),
      .o_seq_start_pc       (seq_start_pc),
      .o_seq_halt           (seq_halt),
      .i_seq_halted         (seq_halted),
      .o_tick_load          (tick_load),
      .o_tick_load_value    (tick_load_value),
      .i_seq_pc             (seq_pc),
      .i_seq_irq            (seq_irq),
      .i_seq_late_count     (seq_late_count),
      .i_ttl_late_count     (ttl_late_count),
      .i_late_start_count   (late_start_count),
      .o_zone_cfg           (zone_cfg),
      .o_ttl_cfg            (ttl_cfg),
      .o_abort_enable       (abort_enable),
      .o_acquire_timeout    (acquire_timeout),
      .o_late_start_enable  (late_start_enable),
      .o_abort_req          (abort_req_reg),
      .o_abort_clear_req    (abort_clear_req),
      .i_abort              (abort),
      .i_abort_done         (abort_done),
      .o_fault_pop          (fault_pop),
      .i_fault_head_valid   (fault_head_valid),
      .i_fault_head         (fault_head),
      .i_fault_drops        (fault_drops),
      .i_fault_count        (fault_count),
      .o_result_pop         (result_pop),
      .i_result_head_valid  (result_head_valid),
      .i_result_head        (result_head),
      .i_result_count       (result_count),
      .i_result_drops       (result_drops),
      .o_clamp_clear        (clamp_clear),
      .i_clamp_sticky       (clamp_sticky),
      .i_clamp_count        (clamp_count),
      .i_lane_state         (lane_state),
      .o_cam_gain           (cam_gain),
      .o_cam_err_max        (cam_err_max),
      .o_cam_trim_max       (cam_trim_max),
      .o_cam_trim_step      (cam_trim_step),
      .o_cam_target_wr_valid(cam_target_wr_valid),
      .o_cam_target_wr_lane (cam_target_wr_lane),
      .o_cam_target_wr_value(cam_target_wr_value),
      .i_cam_trim           (cam_trim),
      .i_cam_target         (cam_target),
      .i_cam_stray_count    (cam_stray_count),
      .i_cam_drop_count     (cam_drop_count),
      .i_result_head_source (result_head_source),
      .i_zone_count         (zone_count),
      .o_irq                (o_irq),
      .o_fault_valid        (fault_valid[FSRC_REGS]),
      .o_fault              (fault[FSRC_REGS]),
      .i_fault_ready        (fault_ready[FSRC_REGS])
  );

  // ==========================================================================
  // Sequencer and timebase
  // ==========================================================================

  bcy_seq u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_time           (frame_time),
      .o_tick_ahead     (tick_ahead),
      .i_tbl_wr         (tbl_wr),
      .i_run            (seq_run),
      .i_start_pc       (seq_start_pc),
      .i_halt           (seq_halt),
      .o_halted         (seq_halted),
      .i_tick_load      (tick_load),
      .i_tick_load_value(tick_load_value),
      .o_pc             (seq_pc),
      .o_irq            (seq_irq),
      .o_late_count     (seq_late_count),
      .i_trigger        (i_trigger),
      .o_lane_cmd_valid (lane_cmd_valid),
      .o_lane_cmd       (lane_cmd),
      .i_lane_cmd_ready (lane_cmd_ready),
      .o_win_cmd_valid  (win_cmd_valid),
      .o_win_cmd        (win_cmd),
      .i_win_cmd_ready  (win_cmd_ready),
      .o_ttl_evt_valid  (ttl_evt_valid),
      .o_ttl_evt        (ttl_evt),
      .i_ttl_evt_ready  (ttl_evt_ready),
      .o_pend_valid     (pend_valid),
      .o_pend_channel   (pend_channel),
      .o_pend_window    (pend_window),
      .i_results        (results),
      .o_cam_win_valid  (cam_win_valid),
      .o_cam_win        (cam_win),
      .i_cam_win_ready  (cam_win_ready),
      .o_cam_pend_valid (cam_pend_valid),
      .o_cam_pend_lane  (cam_pend_lane),
      .o_cam_pend_window(cam_pend_window),
      .i_cam_windows    (cam_windows),
      .i_cam_outcomes   (cam_outcomes),
      .o_abort_req      (abort_req_seq),
      .i_abort          (abort),
      .o_fault_valid    (fault_valid[FSRC_SEQ]),
      .o_fault          (fault[FSRC_SEQ]),
      .i_fault_ready    (fault_ready[FSRC_SEQ])
  );

  // ==========================================================================
  // Lane control and ownership
  // ==========================================================================

  bcy_junction u_junction (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_time             (frame_time),
      .i_tick_ahead       (tick_ahead),
      .i_tbl_wr           (tbl_wr),
      .i_bank             (stage_bank),
      .o_bank_ref         (bank_ref),
      .i_lane_cmd_valid   (lane_cmd_valid),
      .i_lane_cmd         (lane_cmd),
      .o_lane_cmd_ready   (lane_cmd_ready),
      .i_acquire_timeout  (acquire_timeout),
      .i_pend_valid       (pend_valid),
      .i_pend_channel     (pend_channel),
      .i_pend_window      (pend_window),
      .i_late_start_enable(late_start_enable),
      .o_late_start_count (late_start_count),
      .i_results          (results),
      .i_bcast_valid      (bcast_valid),
      .i_bcast            (bcast),
      .o_traj_stage_valid (traj_stage_valid),
      .o_traj_stage_cand  (traj_stage_cand),
      .o_traj_stage       (traj_stage),
      .i_traj_stage_done  (traj_stage_done),
      .o_loc_stage_valid  (loc_stage_valid),
      .o_loc_stage_cand   (loc_stage_cand),
      .o_loc_stage_grid   (loc_stage_grid),
      .o_loc_stage_pos    (loc_stage_pos),
      .i_loc_stage_done   (loc_stage_done),
      .i_loc_stage_outside(loc_stage_outside),
      .o_go               (lane_go),
      .o_go_cand          (lane_go_cand),
      .o_traj_set_valid   (traj_set_valid),
      .o_traj_set_pos     (traj_set_pos),
      .i_traj_done        (traj_done),
      .o_lane_ctx         (lane_ctx),
      .o_owner            (owner),
      .o_lane_state       (lane_state),
      .i_trim_differs     (cam_trim_differs),
      .o_lane_correctable (cam_lane_correctable),
      .o_lane_correcting  (cam_lane_correcting),
      .o_lane_step        (cam_lane_step),
      .o_lane_play_done   (cam_lane_play_done),
      .o_lane_leave       (cam_lane_leave),
      .o_lane_clear       (cam_lane_clear),
      .o_split_valid      (cam_split_valid),
      .o_split_from       (cam_split_from),
      .o_split_to         (cam_split_to),
      .i_abort            (abort),
      .i_abort_clear      (abort_clear),
      .o_fault_valid      (fault_valid[FSRC_JUNCTION]),
      .o_fault            (fault[FSRC_JUNCTION]),
      .i_fault_ready      (fault_ready[FSRC_JUNCTION]),
      .o_fault_drops      (fault_src_drops[FSRC_JUNCTION])
  );

  // ==========================================================================
  // Trajectories and locators
  // ==========================================================================

  bcy_traj u_traj (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_time          (frame_time),
      .i_tbl_wr        (tbl_wr),
      .i_stage_valid   (traj_stage_valid),
      .i_stage_cand    (traj_stage_cand),
      .i_stage         (traj_stage),
      .o_stage_done    (traj_stage_done),
      .i_go            (lane_go),
      .i_go_cand       (lane_go_cand),
      .i_set_valid     (traj_set_valid),
      .i_set_pos       (traj_set_pos),
      .i_abort         (abort),
      .o_pos_next_valid(pos_next_valid),
      .o_pos_next      (pos_next),
      .o_pos           (pos),
      .o_vel           (vel),
      .o_done          (traj_done),
      .o_fault_valid   (fault_valid[FSRC_TRAJ]),
      .o_fault         (fault[FSRC_TRAJ]),
      .i_fault_ready   (fault_ready[FSRC_TRAJ]),
      .o_fault_drops   (fault_src_drops[FSRC_TRAJ])
  );

  bcy_locate u_locate (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_time          (frame_time),
      .i_pos_next_valid(pos_next_valid),
      .i_pos_next      (pos_next),
      .i_pos           (pos),
      .i_trim          (cam_trim),
      .i_correcting    (cam_lane_correcting),
      .i_stage_valid   (loc_stage_valid),
      .i_stage_cand    (loc_stage_cand),
      .i_stage_grid    (loc_stage_grid),
      .i_stage_pos     (loc_stage_pos),
      .o_stage_done    (loc_stage_done),
      .o_stage_outside (loc_stage_outside),
      .i_go            (lane_go),
      .i_go_cand       (lane_go_cand),
      .o_loc           (loc),
      .o_fault_valid   (fault_valid[FSRC_LOCATE]),
      .o_fault         (fault[FSRC_LOCATE]),
      .i_fault_ready   (fault_ready[FSRC_LOCATE]),
      .o_fault_drops   (fault_src_drops[FSRC_LOCATE])
  );

  // ==========================================================================
  // Frame datapath
  // ==========================================================================

  bcy_horner u_horner (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_time    (frame_time),
      .i_tbl_wr  (tbl_wr),
      .i_owner   (owner),
      .i_lane_ctx(lane_ctx),
      .i_loc     (loc),
      .o_htag    (htag),
      .o_hslot   (hslot)
  );

  bcy_post u_post (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_time        (frame_time),
      .i_tbl_wr      (tbl_wr),
      .i_bank        (bank),
      .i_cal_valid   (cal_valid),
      .i_htag        (htag),
      .i_hslot       (hslot),
      .o_pslot       (pslot),
      .i_abort       (abort),
      .o_ramp_done   (ramp_done),
      .i_restart     (dac_restart),
      .i_applied     (applied),
      .i_clamp_clear (clamp_clear),
      .o_clamp_sticky(clamp_sticky),
      .o_clamp_count (clamp_count),
      .o_fault_valid (fault_valid[FSRC_POST]),
      .o_fault       (fault[FSRC_POST]),
      .i_fault_ready (fault_ready[FSRC_POST])
  );

  bcy_dacout u_dacout (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time       (frame_time),
      .i_cal_valid  (cal_valid),
      .i_pslot      (pslot),
      .o_dac_valid  (o_dac_valid),
      .i_dac_ready  (i_dac_ready),
      .o_dac_data   (o_dac_data),
      .o_dac_pair   (o_dac_pair),
      .o_dac_update (o_dac_update),
      .o_underrun   (underrun),
      .o_restart    (dac_restart),
      .o_applied    (applied),
      .o_fault_valid(fault_valid[FSRC_DACOUT]),
      .o_fault      (fault[FSRC_DACOUT]),
      .i_fault_ready(fault_ready[FSRC_DACOUT])
  );

  // ==========================================================================
  // Readout, feedback and TTL
  // ==========================================================================

  bcy_readout u_readout (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time         (frame_time),
      .i_det          (i_det),
      .i_zone_cfg     (zone_cfg),
      .i_pos          (pos),
      .i_vel          (vel),
      .i_win_cmd_valid(win_cmd_valid),
      .i_win_cmd      (win_cmd),
      .o_win_cmd_ready(win_cmd_ready),
      .i_abort        (abort),
      .o_dec_valid    (dec_valid),
      .o_dec          (dec),
      .o_fault_valid  (fault_valid[FSRC_READOUT]),
      .o_fault        (fault[FSRC_READOUT]),
      .i_fault_ready  (fault_ready[FSRC_READOUT]),
      .o_zone_count   (zone_count)
  );

  // Only lane control, the trajectories and the locators drop at the source
  assign fault_src_drops[FSRC_REGS]    = '0;
  assign fault_src_drops[FSRC_SEQ]     = '0;
  assign fault_src_drops[FSRC_POST]    = '0;
  assign fault_src_drops[FSRC_DACOUT]  = '0;
  assign fault_src_drops[FSRC_READOUT] = '0;
  assign fault_src_drops[FSRC_TTL]     = '0;

  bcy_fb u_fb (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_time              (frame_time),
      .i_dec_valid         (dec_valid),
      .i_dec               (dec),
      .i_pend_valid        (pend_valid),
      .i_pend_channel      (pend_channel),
      .i_pend_window       (pend_window),
      .o_results           (results),
      .o_bcast_valid       (bcast_valid),
      .o_bcast             (bcast),
      .i_result_pop        (result_pop),
      .o_result_head_valid (result_head_valid),
      .o_result_head       (result_head),
      .o_result_count      (result_count),
      .o_result_drops      (result_drops),
      .i_fault_valid       (fault_valid),
      .i_fault             (fault),
      .o_fault_ready       (fault_ready),
      .i_fault_src_drops   (fault_src_drops),
      .i_cam_pend_valid    (cam_pend_valid),
      .i_cam_pend_lane     (cam_pend_lane),
      .i_cam_pend_window   (cam_pend_window),
      .i_cam_result_valid  (cam_result_valid),
      .i_cam_result        (cam_result),
      .o_cam_windows       (cam_windows),
      .o_cam_outcomes      (cam_outcomes),
      .o_result_head_source(result_head_source),
      .i_cam_fault_valid   (cam_fault_valid),
      .i_cam_fault         (cam_fault),
      .o_cam_fault_ready   (cam_fault_ready),
      .i_fault_pop         (fault_pop),
      .o_fault_head_valid  (fault_head_valid),
      .o_fault_head        (fault_head),
      .o_fault_drops       (fault_drops),
      .o_fault_count       (fault_count),
      .i_abort_enable      (abort_enable),
      .i_abort_req_reg     (abort_req_reg),
      .i_abort_req_seq     (abort_req_seq),
      .i_underrun          (underrun),
      .i_ramp_done         (ramp_done),
      .i_abort_clear_req   (abort_clear_req),
      .o_abort             (abort),
      .o_abort_done        (abort_done),
      .o_abort_clear       (abort_clear)
  );

  bcy_ttl u_ttl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time       (frame_time),
      .i_tick_ahead (tick_ahead),
      .i_evt_valid  (ttl_evt_valid),
      .i_evt        (ttl_evt),
      .o_evt_ready  (ttl_evt_ready),
      .i_ttl_cfg    (ttl_cfg),
      .i_abort      (abort),
      .o_ttl        (o_ttl),
      .o_late_count (ttl_late_count),
      .o_fault_valid(fault_valid[FSRC_TTL]),
      .o_fault      (fault[FSRC_TTL]),
      .i_fault_ready(fault_ready[FSRC_TTL])
  );

  // ==========================================================================
  // Camera correction
  // ==========================================================================

  bcy_cam u_cam (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_time            (frame_time),
      .i_cam_clk         (i_cam_clk),
      .i_cam_rst_n       (i_cam_rst_n),
      .i_cam_valid       (i_cam_valid),
      .o_cam_ready       (o_cam_ready),
      .i_cam_data        (i_cam_data),
      .i_gain            (cam_gain),
      .i_err_max         (cam_err_max),
      .i_trim_max        (cam_trim_max),
      .i_trim_step       (cam_trim_step),
      .i_target_wr_valid (cam_target_wr_valid),
      .i_target_wr_lane  (cam_target_wr_lane),
      .i_target_wr_value (cam_target_wr_value),
      .i_win_valid       (cam_win_valid),
      .o_win_ready       (cam_win_ready),
      .i_win             (cam_win),
      .i_lane_correctable(cam_lane_correctable),
      .i_lane_correcting (cam_lane_correcting),
      .i_lane_step       (cam_lane_step),
      .i_lane_play_done  (cam_lane_play_done),
      .i_lane_leave      (cam_lane_leave),
      .i_lane_clear      (cam_lane_clear),
      .i_split_valid     (cam_split_valid),
      .i_split_from      (cam_split_from),
      .i_split_to        (cam_split_to),
      .i_abort           (abort),
      .i_lane_pos        (pos),
      .o_trim            (cam_trim),
      .o_target          (cam_target),
      .o_trim_differs    (cam_trim_differs),
      .o_result_valid    (cam_result_valid),
      .o_result          (cam_result),
      .o_fault_valid     (cam_fault_valid),
      .o_fault           (cam_fault),
      .i_fault_ready     (cam_fault_ready),
      .o_stray_count     (cam_stray_count),
      .o_drop_count      (cam_drop_count)
  );

endmodule
