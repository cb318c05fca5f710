"""Test ordering for parallel runs"""

# Folders whose tests simulate a whole top, longest first
TOP_FOLDERS = ("switch_top", "top")


def pytest_collection_modifyitems(session, config, items):
    """Start the top-level simulations first.

    Workers take tests in collection order, so the long top-level runs start
    while the short unit tests fill the remaining workers, and no long run is
    left to start at the end.
    """

    def rank(item):
        parts = item.path.parts
        folder = parts[parts.index("dv") + 1] if "dv" in parts else ""
        return 0 if folder in TOP_FOLDERS else 1

    items.sort(key=rank)
