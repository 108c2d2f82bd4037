-F gsw_pkg.f
-F port/files.f
