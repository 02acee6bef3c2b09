"""Scheduling of the suite over xdist workers."""

import pytest

# Modules whose model builds or simulations take longest, longest first. Their
# tests are dealt out in turn ahead of the rest, so that the big builds start
# together at the beginning of a run and the short tests fill the end.
LONG_MODULES = (
    "test_top_sessions.py",
    "test_top_infield.py",
    "test_tap.py",
    "test_window_decoder.py",
    "test_decode_chain.py",
    "test_session_controller.py",
    "test_regfile.py",
    "test_scan_sequencer.py",
    "test_top_version.py",
)

# Modules whose tests rewrite a case folder that another test of the module
# reads. Each runs whole on one worker (xdist --dist loadgroup).
ONE_WORKER_MODULES = (
    "test_decode_controller.py",
    "test_top_bringup.py",
)


# The marks go on before xdist reads them, and the order is set after pytest's own
@pytest.hookimpl(wrapper=True)
def pytest_collection_modifyitems(items):
    for item in items:
        if item.path.name in ONE_WORKER_MODULES:
            item.add_marker(pytest.mark.xdist_group(item.path.stem))
    result = yield

    queues = {name: [item for item in items if item.path.name == name] for name in LONG_MODULES}
    dealt = []
    while any(queues.values()):
        for queue in queues.values():
            if queue:
                dealt.append(queue.pop(0))
    items[:] = dealt + [item for item in items if item.path.name not in LONG_MODULES]
    return result
