-f dv/tb/files.f
