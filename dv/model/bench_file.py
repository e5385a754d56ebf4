"""Reading a file that a unit bench wrote into its test folder."""


def read_bench_file(folder, name, reader):
    """The reader's result, or None once a FAIL line has said why the file can't be read."""
    path = folder / name
    if not path.is_file():
        print(f"FAIL: {name} is missing")
        return None
    try:
        return reader(path)
    except ValueError as error:
        print(f"FAIL: {error}")
        return None
