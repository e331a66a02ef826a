module dlp_llrmem_pack #(
    parameter int unsigned LANES = dlp_pkg::LANES
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  regs_core_pack_en_i,
    input dlp_pkg::dlp_cb_task_t rrec_core_task_i,
    input logic                  task_take_i,
    input logic                  sched_llrmem_start_i,

    // normal banks
    input logic [dlp_pkg::BANKS-1:0] bank_free_i,
    input logic [dlp_pkg::BANKS-1:0] bank_loaded_i,
    input logic [dlp_pkg::BANKS-1:0] bank_decoding_i,

    // forming bank and the slot of the next member
    output logic [   dlp_pkg::BANK_W-1:0] form_bank_o,
    output logic                          task_ok_o,
    output logic                          task_open_o,
    output logic                          task_join_o,
    output logic [dlp_pkg::SEG_IDX_W-1:0] task_segment_o,
    output logic [      dlp_pkg::Z_W-1:0] task_base_o,

    // members of banks A and B
    output logic [1:0][  dlp_pkg::SEGMENTS_W-1:0]                      bank_segments_o,
    output logic [1:0][dlp_pkg::SEGMENTS_MAX-1:0][dlp_pkg::ITER_W-1:0] bank_caps_o
);

  import dlp_pkg::*;

  // join fields of segment 0
  typedef struct packed {
    logic                pack_en;
    logic                single;
    logic                bg;
    logic [Z_W-1:0]      z;
    logic [OFFSET_W-1:0] offset;
    logic [ITER_W-1:0]   cap;
  } lead_t;

  logic  [BANK_W-1:0]                               form_bank_q;
  lead_t [       1:0]                               lead_q;
  logic  [       1:0][  SEGMENTS_W-1:0]             segments_q;
  logic  [       1:0][SEGMENTS_MAX-1:0][ITER_W-1:0] caps_q;
  logic  [       1:0][         Z_W-1:0]             base_q;

  // members per pack, G = min(8, floor(LANES / Z)) by comparisons against constants
  function automatic logic [SEGMENTS_W-1:0] pack_room(input logic [Z_W-1:0] z);
    for (int members = SEGMENTS_MAX; members > 1; members--) begin
      if (z <= Z_W'(LANES / members)) begin
        return SEGMENTS_W'(members);
      end
    end
    return SEGMENTS_W'(1);
  endfunction

  // banks A and B, the forming one is the one not decoding
  logic              form_index;
  logic [BANK_W-1:0] other_bank;

  assign form_bank_o = form_bank_q;
  assign form_index  = form_bank_q[0];
  assign other_bank  = form_bank_q ^ BANK_B;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_bank_q <= BANK_A;
    end else if (sched_llrmem_start_i) begin
      form_bank_q <= form_bank_q ^ BANK_B;
    end
  end

  // join rule
  lead_t lead;
  logic  task_fits;
  logic  pack_open;

  assign lead = lead_q[form_index];

  always_comb begin
    task_fits = rrec_core_task_i.c == CB_W'(1) && rrec_core_task_i.z <= Z_W'(PACK_Z_MAX) &&
        rrec_core_task_i.bg == lead.bg && rrec_core_task_i.z == lead.z &&
        rrec_core_task_i.offset == lead.offset && rrec_core_task_i.cap <= lead.cap;
    pack_open = lead.pack_en && lead.single && bank_loaded_i[form_bank_q] &&
        bank_decoding_i[other_bank] && segments_q[form_index] < pack_room(lead.z);
    task_open_o = bank_free_i[form_bank_q];
    task_join_o = pack_open && task_fits;
    task_ok_o = task_open_o || task_join_o;
    task_segment_o = task_open_o ? '0 : SEG_IDX_W'(segments_q[form_index]);
    task_base_o = task_open_o ? '0 : base_q[form_index];
  end

  // member count, caps and the next lane base
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segments_q <= '0;
      lead_q     <= '0;
      caps_q     <= '0;
      base_q     <= '0;
    end else if (task_take_i) begin
      if (task_open_o) begin
        segments_q[form_index]     <= SEGMENTS_W'(1);
        lead_q[form_index].pack_en <= regs_core_pack_en_i;
        lead_q[form_index].single  <= rrec_core_task_i.c == CB_W'(1);
        lead_q[form_index].bg      <= rrec_core_task_i.bg;
        lead_q[form_index].z       <= rrec_core_task_i.z;
        lead_q[form_index].offset  <= rrec_core_task_i.offset;
        lead_q[form_index].cap     <= rrec_core_task_i.cap;
        caps_q[form_index]         <= '0;
        caps_q[form_index][0]      <= rrec_core_task_i.cap;
      end else begin
        segments_q[form_index] <= segments_q[form_index] + SEGMENTS_W'(1);
        caps_q[form_index][task_segment_o] <= rrec_core_task_i.cap;
      end
      base_q[form_index] <= task_base_o + rrec_core_task_i.z;
    end
  end

  assign bank_segments_o = segments_q;
  assign bank_caps_o     = caps_q;

  logic unused_task;
  assign unused_task = ^rrec_core_task_i;

endmodule
