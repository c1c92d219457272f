// The reference model written from the specification
dv/unit/vertex/tb_vertex_ref_pkg.sv
