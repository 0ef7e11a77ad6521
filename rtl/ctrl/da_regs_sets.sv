// Shadow and active sets of each camera, the two contexts and the commit flags taken from them.
module da_regs_sets
  import da_pkg::*;
  import da_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTER ACCESS
    input  logic       [CAMERAS-1:0][CFG_WORDS-1:0] regs_sets_write,
    input  logic       [       31:0]                regs_sets_data,
    output cfg_words_t [CAMERAS-1:0]                sets_regs_shadow,

    // SEQUENCER
    input  logic [CAMERAS-1:0] regs_sets_take,             // start of the camera takes its commit
    input  logic               ctrl_regs_fill,
    input  logic               ctrl_regs_take,
    input  logic               ctrl_regs_camera,
    input  logic               ctrl_regs_ctx,
    output logic [CAMERAS-1:0] regs_ctrl_history_change,
    output logic [CAMERAS-1:0] regs_ctrl_tnr_enable,
    output logic [CAMERAS-1:0] regs_ctrl_shadow_ir_plane,
    output logic [CAMERAS-1:0] regs_ctrl_active_ir_plane,

    // UNITS
    output cfg_t       [        1:0] regs_all_cfg,
    output frame_cfg_t [CAMERAS-1:0] regs_ref_active_frame,
    output tnr_cfg_t   [CAMERAS-1:0] regs_ref_active_tnr
);

  // SHADOW AND ACTIVE SETS
  // Software writes the shadow set, and the camera's frames run on its active
  // set. A start that takes the camera's commit copies the shadow set over.
  cfg_words_t [CAMERAS-1:0] shadow_q;
  cfg_t [CAMERAS-1:0] active_q;

  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_set
    for (genvar word = 0; word < CFG_WORDS; word++) begin : g_shadow
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q[camera][word] <= CFG_RESET[word];
        end else if (regs_sets_write[camera][word]) begin
          shadow_q[camera][word] <= regs_sets_data & CFG_MASK[word];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[camera] <= cfg_from_words(CFG_RESET);
      end else if (regs_sets_take[camera]) begin
        active_q[camera] <= cfg_from_words(shadow_q[camera]);
      end
    end
  end

  assign sets_regs_shadow = shadow_q;

  // CONTEXTS
  // The next context takes the starting camera's shadow set with a commit,
  // or its active set without one.
  cfg_t [1:0] context_q;
  cfg_t context_fill;

  assign context_fill = ctrl_regs_take ? cfg_from_words(
      shadow_q[ctrl_regs_camera]
  ) : active_q[ctrl_regs_camera];

  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_context
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        context_q[ctx] <= cfg_from_words(CFG_RESET);
      end else if (ctrl_regs_fill && ctrl_regs_ctx != ctx[0]) begin
        context_q[ctx] <= context_fill;
      end
    end
  end

  assign regs_all_cfg = context_q;

  // ACTIVE SETS FOR THE REST SCRUB
  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_active
    assign regs_ref_active_frame[camera] = active_q[camera].frame;
    assign regs_ref_active_tnr[camera]   = active_q[camera].tnr;
    assign regs_ctrl_tnr_enable[camera]  = active_q[camera].tnr.enable;
  end

  // COMMIT FLAGS
  // The history key and the IR-plane flag are kept per camera from the next
  // shadow set and the next active set, so that the stamp is only a few gates
  // from flops.
  typedef struct packed {
    logic [COL_W-1:0] width;
    logic [ROW_W-1:0] height;
    cfa_e cfa;
    pattern_e pattern;
    logic [3:0] phase;
    logic tnr_enable;
    logic [1:0][39:0] ref_base;
    logic [15:0] ref_stride;
  } history_key_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the other settings keep the history
  function automatic history_key_t history_key(input cfg_t cfg);
    history_key_t key;
    key.width = cfg.frame.width;
    key.height = cfg.frame.height;
    key.cfa = cfg.frame.cfa;
    key.pattern = cfg.frame.pattern;
    key.phase = cfg.frame.phase;
    key.tnr_enable = cfg.tnr.enable;
    key.ref_base = cfg.tnr.ref_base;
    key.ref_stride = cfg.tnr.ref_stride;
    return key;
  endfunction

  function automatic logic ir_plane(input cfg_t cfg);
    return cfg.out.ir_enable && cfg.frame.pattern != PATTERN_BAYER;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  cfg_words_t [CAMERAS-1:0] shadow_next;
  cfg_t [CAMERAS-1:0] shadow_cfg_next;
  cfg_t [CAMERAS-1:0] active_next;
  logic [CAMERAS-1:0] history_change_q;
  logic [CAMERAS-1:0] shadow_ir_plane_q;
  logic [CAMERAS-1:0] active_ir_plane_q;

  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_flags
    for (genvar word = 0; word < CFG_WORDS; word++) begin : g_shadow_next
      assign shadow_next[camera][word] = regs_sets_write[camera][word] ?
          regs_sets_data & CFG_MASK[word] : shadow_q[camera][word];
    end

    assign shadow_cfg_next[camera] = cfg_from_words(shadow_next[camera]);
    assign active_next[camera] = regs_sets_take[camera] ? cfg_from_words(
        shadow_q[camera]
    ) : active_q[camera];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        history_change_q[camera]  <= 1'b0;
        shadow_ir_plane_q[camera] <= 1'b0;
        active_ir_plane_q[camera] <= 1'b0;
      end else begin
        history_change_q[camera] <= history_key(
            shadow_cfg_next[camera]
        ) != history_key(
            active_next[camera]
        );
        shadow_ir_plane_q[camera] <= ir_plane(shadow_cfg_next[camera]);
        active_ir_plane_q[camera] <= ir_plane(active_next[camera]);
      end
    end
  end

  assign regs_ctrl_history_change  = history_change_q;
  assign regs_ctrl_shadow_ir_plane = shadow_ir_plane_q;
  assign regs_ctrl_active_ir_plane = active_ir_plane_q;

endmodule
