# Arverne-SD

## Running the tests

```
make lint test elab
```
