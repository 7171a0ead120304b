"""Archive jobs whose layouts differ, queued back to back."""

from queue_tests import Plan, close, finish_queue, job, make_entry, start, store_first, submit

# set by register(): the helpers of gen.py
base = None

LATENCY = (2, 30)
ERRLOG_STATUS = 0x01C


def layout_back_to_back(writer, seed):
    """Three descriptors of queue 0 (64 entries) submitted at once, each with a
    layout of its own: BIL with a staging store, BIP without one, then BIL again.
    Memory answers every burst 2 to 30 clocks after its address, so each job
    starts the clock its predecessor's record is written. Every job must end DONE
    with the model's packets and no error entry."""
    writer.begin_phase(0)
    writer.command('latency', *LATENCY)
    plan = Plan(0, entries=64)
    specs = [job(16, 6, 17, lossless=False, order='bil', ls=1, lxy=2, budget=1600),
             job(8, 2, 47, lossless=False, progression='quality', layers=2, ls=0, lxy=0,
                 budget=320),
             job(8, 4, 24, lossless=False, order='bil', ls=0, lxy=1, budget=576)]
    for spec in specs:
        make_entry(writer, plan, spec, seed)
    store_first(writer, plan, len(specs))
    start(writer, [plan])
    submit(writer, plan, len(specs))
    finish_queue(writer, plan)
    writer.read(ERRLOG_STATUS, 0, 0x13F,
                'ERROR:_three_layouts_back_to_back_at_latency_%d_to_%d,_expected_an_empty_'
                'error_log' % LATENCY)
    writer.phase['strict_log'] = True
    close(writer, [plan])


def register(module, tests):
    global base
    base = module
    tests.update({'layout_back_to_back': layout_back_to_back})
