-f dv/xlat/files.f
