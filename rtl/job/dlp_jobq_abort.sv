module dlp_jobq_abort
  import dlp_pkg::*;
#(
    parameter  int unsigned POS_W = 16,
    parameter  int unsigned JOBS  = 4,
    localparam int unsigned JOB_W = $clog2(JOBS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        regs_abort_valid_i,
    input logic [TAG_W-1:0]            regs_abort_tag_i,
    input logic [POS_W-1:0]            prod_pos_i,
    input logic [POS_W-1:0]            proc_pos_i,
    input logic                        desc_valid_i,
    input logic                        desc_arrive_i,
    input logic [TAG_W-1:0]            desc_tag_i,
    input logic [ JOBS-1:0]            job_claimable_i,
    input logic [ JOBS-1:0][TAG_W-1:0] job_tag_i,
    input logic [JOB_W-1:0]            head_i,

    output logic [ JOBS-1:0] job_hit_o,
    output logic             arrive_claim_o,
    output logic             drop_valid_o,
    output logic [TAG_W-1:0] drop_tag_o
);

  localparam int unsigned ABORTS = 4;

  typedef logic [POS_W-1:0] pos_t;

  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
    pos_t pos;
  } abort_t;

  function automatic logic [ABORTS-1:0] first_set(input logic [ABORTS-1:0] match);
    logic [ABORTS-1:0] first;
    logic found;
    first = '0;
    found = 1'b0;
    for (int unsigned entry = 0; entry < ABORTS; entry++) begin
      if (!found && match[entry]) begin
        first[entry] = 1'b1;
        found = 1'b1;
      end
    end
    return first;
  endfunction

  // a position lies below a limit when its distance to the limit, wrapped, is negative
  function automatic logic below(input pos_t pos, input pos_t limit);
    pos_t distance;
    distance = pos - limit;
    return distance[POS_W-1];
  endfunction

  // pending aborts, oldest first
  abort_t [ABORTS-1:0] abort_q;
  abort_t [ABORTS-1:0] abort_next;
  logic abort_in_valid_q;
  logic abort_in_waited_q;
  logic [TAG_W-1:0] abort_in_tag_q;
  pos_t abort_in_pos_q;
  logic abort_take;
  logic abort_in_reached;
  logic abort_store;
  logic abort_drop_new;
  logic [ABORTS-1:0] arrive_hit;
  logic [ABORTS-1:0] sweep_hit;
  logic sweep_drop;
  logic [ABORTS-1:0] abort_remove;
  logic [$clog2(ABORTS):0] abort_count;

  // the arrival claim goes first, and a new abort waits one cycle so it sees the arriving tag,
  // but no longer, because descriptors of one burst can arrive in consecutive cycles
  assign abort_take = abort_in_valid_q && (!desc_valid_i || abort_in_waited_q);
  assign abort_in_reached = !below(proc_pos_i, abort_in_pos_q);

  always_comb begin
    abort_count = '0;
    for (int unsigned entry = 0; entry < ABORTS; entry++) begin
      abort_count = abort_count + ($clog2(ABORTS) + 1)'(abort_q[entry].valid);
    end
  end

  // the oldest claimable job with the tag, from the head of the table
  always_comb begin
    logic found;
    logic [JOB_W-1:0] idx;
    job_hit_o = '0;
    found = 1'b0;
    for (int unsigned age = 0; age < JOBS; age++) begin
      idx = head_i + JOB_W'(age);
      if (!found && job_claimable_i[idx] && job_tag_i[idx] == abort_in_tag_q) begin
        job_hit_o[idx] = abort_take;
        found = 1'b1;
      end
    end

    // a new abort without a job is held whenever a held one drops, even past its P or with a
    // full table, so that the ring never drops two in one cycle
    abort_store = abort_take && job_hit_o == '0 && (sweep_drop
        || (!abort_in_reached && abort_count < ($clog2(ABORTS) + 1)'(ABORTS)));
    abort_drop_new = abort_take && job_hit_o == '0 && !abort_store;
  end

  // oldest matching entries
  logic [ABORTS-1:0] abort_below;
  logic [ABORTS-1:0] arrive_match;
  logic [ABORTS-1:0] sweep_match;

  always_comb begin
    for (int unsigned entry = 0; entry < ABORTS; entry++) begin
      abort_below[entry] = below(proc_pos_i, abort_q[entry].pos);
      arrive_match[entry] = desc_arrive_i && abort_q[entry].valid && abort_below[entry]
          && abort_q[entry].tag == desc_tag_i;
      sweep_match[entry] = abort_q[entry].valid && !abort_below[entry];
    end
  end

  assign arrive_hit = first_set(arrive_match);
  assign sweep_hit = first_set(sweep_match);
  assign arrive_claim_o = arrive_match != '0;
  assign sweep_drop = sweep_match != '0;
  assign abort_remove = arrive_hit | sweep_hit;

  // close the gaps of up to two removed entries, then append
  always_comb begin
    logic [$clog2(ABORTS):0] fill;
    abort_next = '0;
    fill = '0;
    for (int unsigned entry = 0; entry < ABORTS; entry++) begin
      if (abort_q[entry].valid && !abort_remove[entry]) begin
        abort_next[fill[$clog2(ABORTS)-1:0]] = abort_q[entry];
        fill = fill + 1'b1;
      end
    end
    if (abort_store) begin
      abort_next[fill[$clog2(ABORTS)-1:0]] =
          '{valid: 1'b1, tag: abort_in_tag_q, pos: abort_in_pos_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
      abort_in_valid_q <= 1'b0;
      abort_in_waited_q <= 1'b0;
      abort_in_tag_q <= '0;
      abort_in_pos_q <= '0;
    end else begin
      if (regs_abort_valid_i) begin
        abort_in_valid_q  <= 1'b1;
        abort_in_waited_q <= 1'b0;
        abort_in_tag_q    <= regs_abort_tag_i;
        abort_in_pos_q    <= prod_pos_i;
      end else if (abort_take) begin
        abort_in_valid_q <= 1'b0;
      end else if (abort_in_valid_q) begin
        abort_in_waited_q <= 1'b1;
      end
      if (abort_remove != '0 || abort_store) begin
        abort_q <= abort_next;
      end
    end
  end

  // drops, one per cycle
  always_comb begin
    drop_valid_o = abort_drop_new || sweep_drop;
    drop_tag_o   = abort_drop_new ? abort_in_tag_q : '0;
    for (int unsigned entry = 0; entry < ABORTS; entry++) begin
      if (sweep_hit[entry]) begin
        drop_tag_o = abort_q[entry].tag;
      end
    end
  end

endmodule
