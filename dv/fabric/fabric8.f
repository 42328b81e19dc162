+define+ATS_FABRIC_PLANES=8
-f dv/fabric/fabric.f
