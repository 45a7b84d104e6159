import kdb_tx_host as kh
import kdb_tx_model as km


def single(ready_delay=90, position=0):
    """One instance out of reset, a bus on it and a host call."""
    model = km.TxModel(position=position, master=True, ready_delay=ready_delay)
    system = km.TxSystem([model])
    system.reset(0, 0, 4)
    bus = system.bus(0)
    bus.idle(8)
    return system, model, bus, kh.TxHost(bus, positions=[position])


def four(ready_delay=90):
    """Four instances, position 0 the master, all out of reset."""
    system = km.TxSystem(4, ready_delay=ready_delay)
    for position in range(4):
        system.reset(position, 0, 4)
    buses = [system.bus(position) for position in range(4)]
    for bus in buses:
        bus.idle(8)
    return system, buses, kh.TxHost(buses, positions=[0, 1, 2, 3])

