// Start of checking, shared by every checker
tbs_checker_arm.sv
