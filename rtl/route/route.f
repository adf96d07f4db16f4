rtl/route/kus_route_pkg.sv
rtl/route/kus_route.sv
