-F gsw_pkg.f
-F port/files.f
-F core/files.f
-F ctrl/files.f
gsw_top.sv
