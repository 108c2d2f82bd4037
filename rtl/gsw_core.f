-F gsw_pkg.f
-F core/files.f
