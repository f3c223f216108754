ingress_ref.sv
tb.sv
