-F gsw_pkg.f
-F ctrl/files.f
