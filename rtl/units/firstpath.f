// firstpath
../tbs_firstpath_pkg.sv
../tbs_firstpath_table_pkg.sv
../tbs_firstpath_intake.sv
../tbs_firstpath_snapshot.sv
../tbs_firstpath_array_lane.sv
../tbs_firstpath_array_issue.sv
../tbs_firstpath_array_removal.sv
../tbs_firstpath_array_scale.sv
../tbs_firstpath_array.sv
../tbs_firstpath_scan.sv
../tbs_firstpath_context.sv
../tbs_firstpath.sv
