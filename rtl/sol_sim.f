-f rtl/macros/macros.f
