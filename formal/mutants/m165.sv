// pack_room takes its last return only for a lead Z above LANES / 2, and a job that fits has
// the lead's Z and at most PACK_Z_MAX, so no job joins there in either copy
always_comb begin
  assert (dlp_pkg::PACK_Z_MAX <= dlp_pkg::LANES / 2);
  if (gold.lead.z > dlp_pkg::Z_W'(dlp_pkg::LANES / 2)) begin
    assert (!gold.task_fits);
    assert (!gold.task_join_o && !gate.task_join_o);
  end
end
