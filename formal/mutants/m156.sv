localparam logic [2:0] DS_DISPATCH = 3'd3;

// the job index is read only in the dispatch state, and the start that enters it writes the index
always_comb begin
  if (gold.state_q == DS_DISPATCH) begin
    assert (gold.task_job_q == gate.task_job_q);
  end
end
