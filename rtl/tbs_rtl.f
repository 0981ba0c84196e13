// Synthesizable build of Tabernas-UWB
// Paths are relative to this file, so pass it with -F. Each unit keeps its own list in units/.
tbs_pkg.sv
tbs_sine_table_pkg.sv
tbs_farrow_table_pkg.sv
-F units/common.f
-F units/ingress.f
-F units/derotator.f
-F units/resampler.f
-F units/codegen.f
-F units/accumulator.f
-F units/postcorr.f
-F units/compressor.f
-F units/readout.f
-F units/control.f
-F units/firstpath.f
-F units/tracking.f
-F units/acquisition.f
-F units/keystream.f
-F units/livecorr.f
tbs_top.sv
