+define+FZ_SMALL
-f dv/port_bridge/port_bridge.f
