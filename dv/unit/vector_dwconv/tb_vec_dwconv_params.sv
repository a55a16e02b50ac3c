// ============================================================================
// tb_vec_dwconv_params.sv
// Elaborated parameters of the DWCONV modules
// ============================================================================

package tb_vec_dwconv_params_pkg;

  typedef struct {
    string name;
    string path;
    int    lanes;
    int    read_lanes;
  } entry_t;

  // One entry per bound instance, pushed at time 0
  entry_t entries[$];

  localparam int NumModules = 3;
  localparam string ModuleName[NumModules] = '{
      "scn_vec_dwconv",
      "scn_vec_dwconv_mac",
      "scn_vec_dwconv_read"
  };

  // Returns an empty string when every module is present and every instance
  // has the expected lanes and read lanes, else the first difference. A lane
  // count of -1 marks a module without that parameter.
  function automatic string check(input int lanes, input int read_lanes);
    for (int index = 0; index < NumModules; index++) begin
      int found = 0;
      foreach (entries[entry]) begin
        if (entries[entry].name == ModuleName[index]) found++;
      end
      if (found == 0) return $sformatf("no instance of %s", ModuleName[index]);
    end
    foreach (entries[entry]) begin
      if ((entries[entry].lanes != -1 && entries[entry].lanes != lanes)
          || entries[entry].read_lanes != read_lanes) begin
        return $sformatf(
            "%s (%s) at %0d lanes and %0d read lanes",
            entries[entry].name,
            entries[entry].path,
            entries[entry].lanes,
            entries[entry].read_lanes
        );
      end
    end
    return "";
  endfunction

endpackage

module tb_vec_dwconv_params #(
    parameter string Name      = "",
    parameter int    Lanes     = -1,
    parameter int    ReadLanes = -1
);

  initial begin
    tb_vec_dwconv_params_pkg::entries.push_back('{Name, $sformatf("%m"), Lanes, ReadLanes});
  end

endmodule

bind scn_vec_dwconv tb_vec_dwconv_params #(
    .Name     ("scn_vec_dwconv"),
    .Lanes    (LANES),
    .ReadLanes(RD_LANES)
) u_params ();

bind scn_vec_dwconv_mac tb_vec_dwconv_params #(
    .Name     ("scn_vec_dwconv_mac"),
    .Lanes    (LANES),
    .ReadLanes(RD_LANES)
) u_params ();

bind scn_vec_dwconv_read tb_vec_dwconv_params #(
    .Name     ("scn_vec_dwconv_read"),
    .ReadLanes(RD_LANES)
) u_params ();
