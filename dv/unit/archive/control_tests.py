"""Archive jobs whose layouts differ, queued back to back."""

from queue_tests import Plan, close, finish_queue, job, make_entry, start, store_first, submit

# set by register(): the helpers of gen.py
base = None

LATENCY = (2, 30)
ROUNDS = 4
RECORD_LIMIT = 400_000
ERRLOG_STATUS = 0x01C


def layout_back_to_back(writer, seed):
    """Three descriptors of queue 0 (64 entries), each with a layout of its own:
    BIL with a staging store, BIP without one, then BIL again, queued ROUNDS
    times and submitted at once. Memory answers every burst 2 to 30 clocks after
    its address, so each job starts soon after its predecessor's record is
    written and its first bursts meet the new layout at once. Every job must end
    DONE with the model's packets and no error entry."""
    writer.begin_phase(0)
    writer.command('latency', *LATENCY)
    plan = Plan(0, entries=64)
    specs = [job(16, 6, 17, lossless=False, order='bil', ls=1, lxy=2, budget=1600),
             job(8, 2, 47, lossless=False, progression='quality', layers=2, ls=0, lxy=0,
                 budget=320),
             job(8, 4, 24, lossless=False, order='bil', ls=0, lxy=1, budget=576)]
    for _ in range(ROUNDS):
        for spec in specs:
            make_entry(writer, plan, spec, seed)
    count = len(plan.entries)
    store_first(writer, plan, count)
    start(writer, [plan])
    submit(writer, plan, count)
    finish_queue(writer, plan, RECORD_LIMIT)
    writer.read(ERRLOG_STATUS, 0, 0x13F,
                'ERROR:_%d_jobs_of_three_layouts_back_to_back_at_latency_%d_to_%d,_expected_an_'
                'empty_error_log' % ((count,) + LATENCY))
    writer.phase['strict_log'] = True
    close(writer, [plan])


def register(module, tests):
    global base
    base = module
    tests.update({'layout_back_to_back': layout_back_to_back})
