-f dv/fabric/fabric8.f
dv/fabric/ats_fabric_latency_probe.sv
