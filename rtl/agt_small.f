// Small build, the full build's sources with the small configuration
+define+AGT_BUILD_SMALL
-F agt_full.f
