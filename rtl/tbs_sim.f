// Simulation build: the synthesizable build, the macro model and every bound checker
-F tbs_rtl.f
macros/fakeregfile_128x64.sv
-F checkers/arm.f
-F checkers/common.f
-F checkers/ingress.f
-F checkers/derotator.f
-F checkers/resampler.f
-F checkers/codegen.f
-F checkers/accumulator.f
-F checkers/postcorr.f
-F checkers/compressor.f
-F checkers/readout.f
-F checkers/control.f
-F checkers/firstpath.f
-F checkers/tracking.f
-F checkers/acquisition.f
-F checkers/keystream.f
-F checkers/livecorr.f
