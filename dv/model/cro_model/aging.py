from . import layout as L
from .tcpst_model import is_expired

MASK24 = (1 << 24) - 1


def expired_flows(model, now):
    """Flows whose record is expired at tick now, as the lazy check and the probe see them."""
    return [flow for flow in model.flows.values()
            if is_expired(flow.fields, now & MASK24, model.cfg)]


def ambiguous_flows(model, now, margin=2):
    """Flows that expire within margin ticks of now, where the bench's tick may differ from the
    block's by the time a frame spends in the parser."""
    late = expired_flows(model, now + margin)
    early = set(expired_flows(model, now - margin))
    return [flow for flow in late if flow not in early]


def largest_first(model):
    """Directions holding blocks, largest first, as (blocks, flow, dir)."""
    held = [(side.array.blocks, flow, index) for flow in model.flows.values()
            for index, side in enumerate(flow.sides) if side.array.blocks]
    held.sort(key=lambda entry: -entry[0])
    return held


def pressure_flush(model, flow, index):
    """Flushes one direction chosen under pool pressure, with its event when it held an array."""
    side = flow.sides[index]
    direction = flow.direction(index)
    if side.array:
        model._event(None, L.EVENT_PRESSURE_FLUSH, flow, index, direction["next_seq"],
                     side.array.blocks & 0xFFFFFF)
    model._account_flush(flow, index, "pool pressure")
    side.drains += 1
    model._drain(flow, index)


def blocks_needed(model, high_watermark):
    """Directions to flush, largest first, before the free blocks rise above the high mark."""
    free = model.cfg["pool_blocks"] - model.held_blocks()
    needed = 0
    for blocks, _, _ in largest_first(model):
        if free > high_watermark:
            break
        free += blocks
        needed += 1
    return needed


def check_choice(model, chosen, needed):
    """Whether the flushed directions are the largest ones, and at least needed of them.

    chosen lists (flow, dir) in the order the events reported them. Returns a list of errors.
    """
    errors = []
    order = largest_first(model)
    sizes = {(flow.number, index): blocks for blocks, flow, index in order}
    ranked = [blocks for blocks, _, _ in order]
    for position, (flow, index) in enumerate(chosen):
        blocks = sizes.get((flow.number, index))
        if blocks is None:
            errors.append(f"{flow} dir {index} flushed without buffered blocks")
            continue
        if position < len(ranked) and blocks < ranked[position]:
            errors.append(f"{flow} dir {index} with {blocks} blocks flushed as choice "
                          f"{position + 1}, while {ranked[position]} blocks were held by a "
                          f"larger direction")
    if len(chosen) < needed:
        errors.append(f"{len(chosen)} directions flushed, at least {needed} needed")
    return errors
