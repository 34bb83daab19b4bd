// Reduced build for the netlist checks, the full build's sources with the reduced configuration
+define+AGT_BUILD_REDUCED
-F agt_full.f
