import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "lib"))

# Wall time in minutes on a loaded 8-core machine, by test id where
# the cases differ and otherwise by test function. Tests not listed count as one minute.
EXPECTED_MINUTES = {
    "test_top_time_load": 11.0,
    "test_top_det_load_ppm": 10.0,
    "test_top_time_hold": 9.5,
    "test_top_det_load_8": 8.0,
    "test_lanes_marker_errors": 5.0,
    "test_top_det_load_16": 4.5,
    "test_top_det_handover_8": 4.0,
    "test_top_det_load_clustered": 3.5,
    "test_top_det_load_clustered_l128": 3.5,
    "test_top_det_double_error": 2.5,
    "test_top_det_commit": 2.5,
    "test_lanes_efficiency": 2.5,
    "test_lanes_retrain": 2.5,
    "test_top_window_link_lost[retrain_timeout_host_a]": 2.0,
    "test_top_window_link_lost[retrain_timeout_host_b]": 2.0,
    "test_top_write_bandwidth": 2.0,
    "test_lanes_degrade": 2.0,
    "test_lanes_repair": 1.5,
    "test_top_window_link_kept": 1.3,
    "test_top_retrain_limit": 1.3,
    "test_top_window_link_lost": 1.0,
    "test_top_reset_classes": 1.3,
    "test_lanes_train[train_ppm]": 1.2,
    "test_top_time_master_reset": 1.5,
    "test_top_time_step_events": 0.6,
    "test_top_cover_states": 0.5,
}
DEFAULT_MINUTES = 1.0


def expected_minutes(item):
    name = item.name.split("::")[-1]
    return EXPECTED_MINUTES.get(name, EXPECTED_MINUTES.get(item.originalname, DEFAULT_MINUTES))


def pytest_configure(config):
    # One test at a time per worker, so the order below is the order of hand-out
    if hasattr(config.option, "maxschedchunk") and config.option.maxschedchunk is None:
        config.option.maxschedchunk = 1


def pytest_collection_modifyitems(session, config, items):
    """Longest first, with the first two tests of each worker paired longest with shortest.

    The load scheduler gives every worker two tests at the start and then one
    more each time one ends. Worker ``k`` starts with tests ``2k`` and
    ``2k + 1``, so we place the longest tests where each worker gets one of the
    first ``n`` and one of the next ``n``, in opposite order.
    """
    ordered = sorted(items, key=expected_minutes, reverse=True)
    workers = getattr(config, "workerinput", {}).get("workercount", 1)
    if workers > 1 and len(ordered) >= 2 * workers:
        first = ordered[:workers]
        second = ordered[workers:2 * workers][::-1]
        paired = [test for pair in zip(first, second) for test in pair]
        ordered = paired + ordered[2 * workers:]
    items[:] = ordered
