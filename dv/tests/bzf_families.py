from model import channels

FAMILIES = (channels.rayleigh, channels.correlated, channels.line_of_sight, channels.rank_deficient)


def family_subbands(build, rng, count, offset, families=FAMILIES):
    """Quantized subbands that take the families in turn, starting at offset."""
    return [channels.quantize(families[(index + offset) % len(families)](build, rng)) for index in range(count)]


def flip_cycles(env, carrier):
    """Cycles at which the carrier's bit of bank_sel_o changed."""
    cycles = []
    previous = 0
    for cycle, value in env.bank_changes:
        if (value ^ previous) >> carrier & 1:
            cycles.append(cycle)
        previous = value
    return cycles
