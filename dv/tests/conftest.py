"""Orders the simulation items for pytest-xdist so that the workers start on different
Verilator builds, and the quick Python tests fill in at the end."""


def pytest_collection_modifyitems(items):
    sims, others = [], []
    for item in items:
        callspec = getattr(item, "callspec", None)
        (sims if callspec and "cfg" in callspec.params else others).append(item)
    builds = {}  # (test function, configuration) -> its items, which share one build
    for item in sims:
        builds.setdefault((item.originalname, item.callspec.params["cfg"]), []).append(item)
    # --maxschedchunk 1 hands each worker two items to start with: two of one build each
    first = [item for group in builds.values() for item in group[:2]]
    rest = [item for group in builds.values() for item in group[2:]]
    items[:] = first + rest + others
