// The reference written from the specification, and the C++ model's vertex
// code through DPI-C
dv/unit/vertex/tb_vertex_ref_pkg.sv
dv/top/model/gv_model_vertex.cpp
dv/top/model/gv_model_vertex_dpi.cpp
